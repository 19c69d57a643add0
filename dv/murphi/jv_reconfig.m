-- ============================================================================
-- jv_reconfig.m : Message model of live partition reconfiguration
-- ============================================================================

-- ============================================================================
-- Size and variants
-- ============================================================================
-- One model, checked in five runs that differ in the commits the host may
-- write and in the traffic the tiles make, to keep each run within minutes:
--   MENU 1  tile moves, with DMA, AMO, LR/SC and barriers
--   MENU 2  bank swaps, with DMA, AMO, LR/SC and barriers, without stores
--   MENU 3  moves of tile 0 and resets of tile 1, with mailboxes and barriers
--   MENU 4  clock gating, power gating and wake, with barriers
--   MENU 5  resets of tile 0 with drain timeouts, with mailboxes and barriers
-- Tile 0 posts stores in runs 1, 3, 4 and 5. PROGRESS false drops the
-- liveness check and the host stop it needs. NEP - 1 epoch values are live,
-- and a switch that finds none free fails an assertion.
-- Tile 0 is the tile that moves, is gated or is woken. Tile 1 stays in
-- partition 0. DMA channel 0 is bound to partition 0, so it is unaffected by
-- moves and affected by bank swaps. The PLAN_* switches
-- restore a rule of the original plan so that its counterexample can be
-- reproduced; the shipped configuration keeps them all false.

const
  NT  : 2;
  NP  : 2;
  NB  : 2;
  NEP : 7;
  QD  : 2;
  NC  : 1;

  MENU                 : 1;
  PROGRESS             : true;

  PLAN_JOIN_NEXT_GEN   : false;
  PLAN_PWRUP_AT_SWITCH : false;
  PLAN_NO_ROUND_TRIP   : false;
  PLAN_EPOCH_PLUS_ONE  : false;

type
  tile_t : 0..NT-1;
  part_t : 0..NP-1;
  bank_t : 0..NB-1;
  chan_t : 0..NC-1;
  ep_t   : 0..NEP-1;
  cnt_t  : 0..QD;
  slot_t : 0..QD-1;
  tag_t  : 0..2;
  mtag_t : 0..1;
  tok_t  : 0..1;

  op_e   : enum {OP_WR, OP_AMO, OP_LR, OP_SC};
  sop_e  : enum {S_BAR, S_SEND, S_RECV};
  st_e   : enum {ST_OK, ST_ERR, ST_RETRY};
  run_e  : enum {R_RUN, R_HALT, R_RESET, R_OFF};
  pwr_e  : enum {PW_ON, PW_CLK, PW_OFF};
  kind_e : enum {K_MOVE, K_SWAP, K_CGATE, K_PGATE, K_WAKE, K_WAKE_SWAP, K_RESET0, K_RESET1};
  ph_e   : enum {C_IDLE, C_PWRUP, C_DRAIN, C_SWITCH, C_GATE};
  pend_e : enum {PN_NONE, PN_BAR, PN_SEND, PN_RECV};

  -- Partition table
  table_t : record
    part  : array [tile_t] of part_t;
    pwr   : array [tile_t] of pwr_e;
    owner : array [bank_t] of part_t;
  end;

  tcfg_t : record
    part  : part_t;
    banks : array [bank_t] of boolean;
    epoch : ep_t;
  end;

  -- Networks
  req_t : record
    op   : op_e;
    tag  : mtag_t;
    part : part_t;
  end;

  fifo_t : record
    cnt : cnt_t;
    q   : array [slot_t] of req_t;
  end;

  rsp_t : record
    valid : boolean;
    st    : st_e;
    scok  : boolean;
  end;

  sreq_t : record
    valid : boolean;
    sop   : sop_e;
  end;

  -- Tile (core and network interface)
  tile_s : record
    run    : run_e;
    gclk   : boolean;
    qin    : boolean;
    cfg    : tcfg_t;
    ack    : ep_t;
    busy0  : boolean;
    op0    : op_e;
    bank0  : bank_t;
    busy1  : boolean;
    bank1  : bank_t;
    done1  : boolean;
    busy2  : boolean;
    sop    : sop_e;
    resv   : boolean;
    rbank  : bank_t;
  end;

  -- Shared-memory bank
  bank_s : record
    owner : part_t;
    ack   : ep_t;
    res   : array [tile_t] of boolean;
  end;

  -- DMA channel
  dma_s : record
    holdin : boolean;
    busy   : boolean;
    bank   : bank_t;
    rq     : boolean;
  end;

  -- Sync unit sideband value
  scfg_t : record
    valid : array [tile_t] of boolean;
    part  : array [tile_t] of part_t;
    drain : array [tile_t] of boolean;
    epoch : ep_t;
  end;

  pend_t : record
    kind : pend_e;
    part : part_t;
  end;

  sync_s : record
    cfg   : scfg_t;
    bpart : array [part_t] of array [tile_t] of boolean;
    barr  : array [part_t] of array [tile_t] of boolean;
    early : array [part_t] of array [tile_t] of boolean;
    mfull : array [part_t] of boolean;
    pend  : array [tile_t] of pend_t;
  end;

  sys_s : record
    owner : array [bank_t] of part_t;
    ack   : ep_t;
  end;

  bcfg_t : record
    owner : part_t;
    epoch : ep_t;
  end;

  -- Partition controller
  ctl_s : record
    ph      : ph_e;
    epoch   : ep_t;
    tab     : table_t;
    nt      : table_t;
    aff     : array [tile_t] of boolean;
    affd    : array [chan_t] of boolean;
    rstnew  : array [tile_t] of boolean;
    wake    : array [tile_t] of boolean;
    short   : boolean;
    qout    : array [tile_t] of boolean;
    qrep    : array [tile_t] of boolean;
    qrt     : array [tile_t] of boolean;
    holdout : array [chan_t] of boolean;
    idlerep : array [chan_t] of boolean;
    hrt     : array [chan_t] of boolean;
    clk     : array [tile_t] of boolean;
    iso     : array [tile_t] of boolean;
    rst     : array [tile_t] of boolean;
    preq    : array [tile_t] of boolean;
    tcfg    : array [tile_t] of tcfg_t;
    bcfg    : array [bank_t] of bcfg_t;
    scfg    : scfg_t;
    sysown  : array [bank_t] of part_t;
    sysep   : ep_t;
  end;

var
  ctl    : ctl_s;
  tiles  : array [tile_t] of tile_s;
  banks  : array [bank_t] of bank_s;
  dma    : array [chan_t] of dma_s;
  sync   : sync_s;
  sys    : sys_s;
  psw    : array [tile_t] of boolean;
  reqnet : array [tile_t] of array [bank_t] of fifo_t;
  sreq   : array [tile_t] of sreq_t;
  rspnet : array [tile_t] of array [tag_t] of rsp_t;

  -- Ghost state for the checks
  host_done : boolean;
  lrv       : array [tile_t] of boolean;
  lrb       : array [tile_t] of bank_t;
  mtok      : array [part_t] of tok_t;

-- ============================================================================
-- Table helpers
-- ============================================================================

function next_epoch(e : ep_t) : ep_t;
begin
  if e = NEP - 1 then
    return 1;
  end;
  return e + 1;
end;

function same_banks(a : table_t; b : table_t; p : part_t) : boolean;
begin
  for k : bank_t do
    if (a.owner[k] = p) != (b.owner[k] = p) then
      return false;
    end;
  end;
  return true;
end;

function has_bank(t : table_t; p : part_t) : boolean;
begin
  return exists k : bank_t do t.owner[k] = p end;
end;

procedure make_tcfg(var c : tcfg_t; t : table_t; u : tile_t; e : ep_t);
begin
  c.part := t.part[u];
  for k : bank_t do
    c.banks[k] := (t.owner[k] = t.part[u]);
  end;
  c.epoch := e;
end;

function is_member(t : table_t; u : tile_t; p : part_t) : boolean;
begin
  return t.pwr[u] = PW_ON & t.part[u] = p;
end;

-- ============================================================================
-- Tile helpers
-- ============================================================================

function tile_live(u : tile_t) : boolean;
begin
  return (tiles[u].run = R_RUN | tiles[u].run = R_HALT) & !tiles[u].gclk;
end;

function tile_idle(u : tile_t) : boolean;
begin
  return !tiles[u].busy0 & !tiles[u].busy1 & !tiles[u].busy2;
end;

function tile_quiesced(u : tile_t) : boolean;
begin
  return tile_live(u) & tiles[u].qin & tile_idle(u);
end;

procedure push_req(u : tile_t; k : bank_t; o : op_e; g : mtag_t);
begin
  assert reqnet[u][k].cnt < QD "request FIFO overflow";
  reqnet[u][k].q[reqnet[u][k].cnt].op   := o;
  reqnet[u][k].q[reqnet[u][k].cnt].tag  := g;
  reqnet[u][k].q[reqnet[u][k].cnt].part := tiles[u].cfg.part;
  reqnet[u][k].cnt := reqnet[u][k].cnt + 1;
end;

procedure send_rsp(u : tile_t; g : tag_t; s : st_e; ok : boolean);
begin
  if rspnet[u][g].valid then
    error "second response for one tag";
  end;
  rspnet[u][g].valid := true;
  rspnet[u][g].st    := s;
  rspnet[u][g].scok  := ok;
end;

procedure clear_tile(u : tile_t);
begin
  tiles[u].qin   := false;
  tiles[u].busy0 := false;
  undefine tiles[u].op0;
  undefine tiles[u].bank0;
  tiles[u].busy1 := false;
  undefine tiles[u].bank1;
  tiles[u].done1 := false;
  tiles[u].busy2 := false;
  undefine tiles[u].sop;
  tiles[u].resv  := false;
  undefine tiles[u].rbank;
  undefine tiles[u].cfg;
  lrv[u] := false;
  undefine lrb[u];
end;

-- ============================================================================
-- Bank helpers
-- ============================================================================

procedure bank_write(k : bank_t);
begin
  for u : tile_t do
    banks[k].res[u] := false;
    if !isundefined(lrb[u]) then
      if lrb[u] = k then
        lrv[u] := false;
      end;
    end;
  end;
end;

-- ============================================================================
-- Sync unit helpers
-- ============================================================================

procedure sync_answer(u : tile_t; s : st_e);
begin
  send_rsp(u, 2, s, false);
end;

procedure barrier_try(p : part_t);
var any : boolean;
    all : boolean;
begin
  any := false;
  all := true;
  for u : tile_t do
    if sync.bpart[p][u] then
      any := true;
      if !sync.barr[p][u] then
        all := false;
      end;
    end;
  end;
  if any & all then
    -- Completion answers exactly the current powered members
    for u : tile_t do
      assert sync.barr[p][u] = (sync.cfg.valid[u] & sync.cfg.part[u] = p)
        "barrier completes with the wrong participants";
      if sync.barr[p][u] then
        assert sync.pend[u].kind = PN_BAR "barrier answer without parked arrival";
        sync.pend[u].kind := PN_NONE;
        undefine sync.pend[u].part;
        sync.barr[p][u] := false;
        sync_answer(u, ST_OK);
      end;
    end;
    if PLAN_JOIN_NEXT_GEN then
      for u : tile_t do
        sync.bpart[p][u] := sync.cfg.valid[u] & sync.cfg.part[u] = p;
        sync.barr[p][u]  := sync.early[p][u];
        sync.early[p][u] := false;
      end;
    end;
  end;
end;

procedure mbox_put(p : part_t);
begin
  assert mtok[p] = 0 "mailbox token count";
  mtok[p] := 1;
end;

procedure mbox_take(p : part_t);
begin
  assert mtok[p] = 1 "mailbox token count";
  mtok[p] := 0;
end;

-- ============================================================================
-- Controller steps
-- ============================================================================

procedure ctl_quiesce();
begin
  for u : tile_t do
    if ctl.aff[u] & ctl.tab.pwr[u] = PW_ON then
      ctl.qout[u] := true;
      ctl.qrt[u]  := true;
    end;
    if ctl.aff[u] then
      ctl.scfg.drain[u] := true;
    end;
  end;
  for c : chan_t do
    if ctl.affd[c] then
      ctl.holdout[c] := true;
      ctl.hrt[c]     := true;
    end;
  end;
  ctl.ph := C_DRAIN;
end;

procedure ctl_finish();
begin
  ctl.ph := C_IDLE;
  undefine ctl.nt;
  for u : tile_t do
    ctl.aff[u]    := false;
    ctl.rstnew[u] := false;
    ctl.wake[u]   := false;
  end;
  for c : chan_t do
    ctl.affd[c] := false;
  end;
  ctl.short := false;
end;

-- An awaited receiver may still report an epoch from many commits ago, so
-- the next epoch skips every value an awaited receiver reports
function epoch_taken(e : ep_t) : boolean;
begin
  if PLAN_EPOCH_PLUS_ONE then
    return false;
  end;
  for u : tile_t do
    if ctl.aff[u] & ctl.nt.pwr[u] = PW_ON & tiles[u].ack = e then
      return true;
    end;
  end;
  for k : bank_t do
    if ctl.nt.owner[k] != ctl.tab.owner[k] & banks[k].ack = e then
      return true;
    end;
  end;
  return false;
end;

procedure ctl_switch();
var e : ep_t;
    n : 0..NEP;
begin
  e := next_epoch(ctl.epoch);
  n := 0;
  while epoch_taken(e) do
    assert n < NEP - 2 "no free epoch value";
    e := next_epoch(e);
    n := n + 1;
  end;
  assert e != ctl.epoch "no free epoch value";
  ctl.epoch := e;
  for k : bank_t do
    if ctl.nt.owner[k] != ctl.tab.owner[k] then
      ctl.bcfg[k].owner := ctl.nt.owner[k];
      ctl.bcfg[k].epoch := ctl.epoch;
    end;
  end;
  ctl.tab := ctl.nt;
  for u : tile_t do
    if ctl.aff[u] then
      make_tcfg(ctl.tcfg[u], ctl.tab, u, ctl.epoch);
      if ctl.tab.pwr[u] = PW_ON then
        ctl.clk[u] := true;
        if !ctl.wake[u] then
          tiles[u].gclk := false;
        end;
        if ctl.rstnew[u] then
          ctl.rst[u] := true;
        end;
      end;
    end;
    ctl.scfg.valid[u] := ctl.tab.pwr[u] = PW_ON;
    ctl.scfg.part[u]  := ctl.tab.part[u];
  end;
  ctl.scfg.epoch := ctl.epoch;
  ctl.sysown     := ctl.tab.owner;
  ctl.sysep      := ctl.epoch;
  ctl.ph := C_SWITCH;
end;

procedure ctl_gate_start();
var gating : boolean;
begin
  gating := false;
  for u : tile_t do
    if ctl.aff[u] & ctl.tab.pwr[u] != PW_ON then
      ctl.clk[u] := false;
      tiles[u].gclk := true;
      if ctl.tab.pwr[u] = PW_OFF & !ctl.preq[u] then
        ctl.iso[u]  := true;
        ctl.preq[u] := true;
        gating := true;
      end;
    end;
  end;
  if gating then
    ctl.ph := C_GATE;
  else
    ctl_finish();
  end;
end;

procedure ctl_release();
begin
  for u : tile_t do
    if ctl.aff[u] & ctl.tab.pwr[u] = PW_ON then
      ctl.qout[u] := false;
      ctl.iso[u]  := false;
    end;
    ctl.scfg.drain[u] := false;
  end;
  for c : chan_t do
    ctl.holdout[c] := false;
  end;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset kind : kind_e; short : boolean do
  rule "host commit"
    !host_done & ctl.ph = C_IDLE & (MENU = 5 | !short)
    & (MENU = 1 -> kind = K_MOVE)
    & (MENU = 2 -> kind = K_SWAP)
    & (MENU = 3 -> (kind = K_MOVE | kind = K_RESET1))
    & (MENU = 5 -> kind = K_RESET0)
    & (MENU = 4 -> (kind = K_CGATE | kind = K_PGATE | kind = K_WAKE | kind = K_WAKE_SWAP))
  ==>
  var nt : table_t;
      ok : boolean;
      up : boolean;
  begin
    nt := ctl.tab;
    ok := true;
    for u : tile_t do
      ctl.rstnew[u] := false;
      ctl.wake[u]   := false;
    end;
    ok := true;
    switch kind
      case K_MOVE:
        nt.part[0] := 1 - ctl.tab.part[0];
      case K_SWAP:
        nt.owner[0] := ctl.tab.owner[1];
        nt.owner[1] := ctl.tab.owner[0];
      case K_CGATE:
        ok := ok & ctl.tab.pwr[0] = PW_ON;
        nt.pwr[0] := PW_CLK;
      case K_PGATE:
        ok := ok & ctl.tab.pwr[0] != PW_OFF;
        nt.pwr[0] := PW_OFF;
      case K_WAKE:
        ok := ok & ctl.tab.pwr[0] != PW_ON;
        nt.pwr[0] := PW_ON;
      case K_WAKE_SWAP:
        ok := ok & ctl.tab.pwr[0] = PW_OFF;
        nt.pwr[0] := PW_ON;
        nt.owner[0] := ctl.tab.owner[1];
        nt.owner[1] := ctl.tab.owner[0];
      case K_RESET0:
        ok := ok & ctl.tab.pwr[0] = PW_ON;
        ctl.rstnew[0] := true;
      case K_RESET1:
        ok := ok & ctl.tab.pwr[1] = PW_ON;
        ctl.rstnew[1] := true;
    end;

    if ok then
      -- Classify
      up := false;
      for u : tile_t do
        if ctl.tab.pwr[u] = PW_OFF & nt.pwr[u] = PW_ON then
          ctl.wake[u]   := true;
          ctl.rstnew[u] := true;
          up := true;
        end;
        ctl.aff[u] := nt.part[u] != ctl.tab.part[u] | nt.pwr[u] != ctl.tab.pwr[u]
                      | ctl.rstnew[u] | !same_banks(ctl.tab, nt, ctl.tab.part[u])
                      | !same_banks(ctl.tab, nt, nt.part[u]);
      end;
      for c : chan_t do
        ctl.affd[c] := !same_banks(ctl.tab, nt, c);
      end;
      ctl.nt    := nt;
      ctl.short := short;

      -- Power-up ahead of quiesce
      if up & !PLAN_PWRUP_AT_SWITCH then
        for u : tile_t do
          if ctl.wake[u] then
            ctl.preq[u] := false;
            ctl.rst[u]  := true;
          end;
        end;
        ctl.ph := C_PWRUP;
      else
        ctl_quiesce();
      end;
    else
      for u : tile_t do
        ctl.rstnew[u] := false;
      end;
    end;
  end;
end;

rule "host stops"
  PROGRESS & !host_done
==>
begin
  host_done := true;
end;

ruleset u : tile_t do
  rule "host start"
    tiles[u].run = R_HALT & !tiles[u].gclk & !ctl.rst[u] & !ctl.iso[u]
  ==>
  begin
    tiles[u].run := R_RUN;
  end;
end;

ruleset p : part_t do
  -- The host serves a mailbox only to release a parked tile
  rule "host mailbox send"
    !sync.mfull[p] & exists v : tile_t do sync.pend[v].kind = PN_RECV & sync.pend[v].part = p end
  ==>
  var done : boolean;
  begin
    done := false;
    for v : tile_t do
      if !done & sync.pend[v].kind = PN_RECV & sync.pend[v].part = p then
        sync.pend[v].kind := PN_NONE;
        undefine sync.pend[v].part;
        sync_answer(v, ST_OK);
        done := true;
      end;
    end;
    if !done then
      sync.mfull[p] := true;
      mbox_put(p);
    end;
  end;

  rule "host mailbox receive"
    sync.mfull[p] & exists v : tile_t do sync.pend[v].kind = PN_SEND & sync.pend[v].part = p end
  ==>
  var done : boolean;
  begin
    sync.mfull[p] := false;
    mbox_take(p);
    done := false;
    for v : tile_t do
      if !done & sync.pend[v].kind = PN_SEND & sync.pend[v].part = p then
        sync.pend[v].kind := PN_NONE;
        undefine sync.pend[v].part;
        sync.mfull[p] := true;
        mbox_put(p);
        sync_answer(v, ST_OK);
        done := true;
      end;
    end;
  end;
end;

-- ============================================================================
-- Controller
-- ============================================================================

ruleset u : tile_t do
  rule "power-up acknowledge timeout"
    ctl.ph = C_PWRUP & ctl.wake[u] & psw[u]
  ==>
  begin
    -- Reject the commit with the old table intact
    for v : tile_t do
      if ctl.wake[v] then
        ctl.preq[v] := true;
        ctl.rst[v]  := false;
      end;
    end;
    ctl_finish();
  end;
end;

rule "power-up acknowledged"
  ctl.ph = C_PWRUP & forall u : tile_t do ctl.wake[u] -> !psw[u] end
==>
begin
  ctl_quiesce();
end;

function drained() : boolean;
begin
  for u : tile_t do
    if ctl.aff[u] & ctl.tab.pwr[u] = PW_ON then
      if !ctl.qrep[u] | (ctl.qrt[u] & !PLAN_NO_ROUND_TRIP) then
        return false;
      end;
    end;
  end;
  for c : chan_t do
    if ctl.affd[c] then
      if !ctl.idlerep[c] | (ctl.hrt[c] & !PLAN_NO_ROUND_TRIP) then
        return false;
      end;
    end;
  end;
  return true;
end;

rule "drain complete"
  ctl.ph = C_DRAIN & drained()
==>
begin
  ctl_switch();
  if PLAN_PWRUP_AT_SWITCH then
    for u : tile_t do
      if ctl.wake[u] then
        ctl.preq[u] := false;
        ctl.rst[u]  := true;
      end;
    end;
  end;
end;

rule "drain timeout"
  ctl.ph = C_DRAIN & ctl.short & !drained() & MENU = 5
==>
begin
  for u : tile_t do
    -- A gated tile keeps quiesce raised until the commit that wakes it
    if ctl.aff[u] & ctl.tab.pwr[u] = PW_ON then
      ctl.qout[u] := false;
    end;
    if ctl.aff[u] then
      ctl.scfg.drain[u] := false;
    end;
    if ctl.wake[u] then
      ctl.preq[u] := true;
      ctl.rst[u]  := false;
    end;
  end;
  for c : chan_t do
    ctl.holdout[c] := false;
  end;
  ctl_finish();
end;

ruleset u : tile_t do
  rule "reset release"
    ctl.ph = C_SWITCH & ctl.rst[u] & !psw[u] & tiles[u].run = R_RESET
  ==>
  begin
    ctl.rst[u] := false;
    tiles[u].run  := R_HALT;
    tiles[u].gclk := false;
  end;
end;

ruleset u : tile_t do
  rule "power-up acknowledge timeout after switch"
    PLAN_PWRUP_AT_SWITCH & ctl.ph = C_SWITCH & ctl.wake[u] & psw[u]
  ==>
  begin
    ctl.preq[u] := true;
    ctl_finish();
  end;
end;

function switch_acked() : boolean;
begin
  for u : tile_t do
    if ctl.aff[u] & ctl.tab.pwr[u] = PW_ON then
      if ctl.rst[u] | tiles[u].ack != ctl.epoch then
        return false;
      end;
    end;
  end;
  for k : bank_t do
    if ctl.bcfg[k].epoch = ctl.epoch & banks[k].ack != ctl.epoch then
      return false;
    end;
  end;
  return sync.cfg.epoch = ctl.epoch & sys.ack = ctl.epoch;
end;

rule "switch acknowledged"
  ctl.ph = C_SWITCH & switch_acked()
==>
begin
  ctl_release();
  ctl_gate_start();
end;

ruleset u : tile_t do
  rule "gate acknowledged"
    ctl.ph = C_GATE & ctl.preq[u] & psw[u] & ctl.aff[u]
    & forall v : tile_t do (ctl.aff[v] & ctl.preq[v]) -> psw[v] end
  ==>
  begin
    ctl_finish();
  end;

  rule "gate acknowledge timeout"
    ctl.ph = C_GATE & ctl.aff[u] & ctl.preq[u] & !psw[u]
  ==>
  begin
    -- Leave the tile isolated with its clock stopped
    ctl_finish();
  end;
end;

-- Registered copies of the quiesced and idle levels
ruleset u : tile_t do
  rule "quiesced report"
    ctl.qrep[u] != tile_quiesced(u)
    | (ctl.qrt[u] & tiles[u].qin = ctl.qout[u] & tile_live(u))
  ==>
  begin
    ctl.qrep[u] := tile_quiesced(u);
    if tiles[u].qin = ctl.qout[u] & tile_live(u) then
      ctl.qrt[u] := false;
    end;
  end;
end;

ruleset c : chan_t do
  -- The idle level is read only while the hold is raised
  rule "idle report"
    ctl.holdout[c]
    & (ctl.idlerep[c] != !dma[c].busy | (ctl.hrt[c] & dma[c].holdin = ctl.holdout[c]))
  ==>
  begin
    ctl.idlerep[c] := !dma[c].busy;
    if dma[c].holdin = ctl.holdout[c] then
      ctl.hrt[c] := false;
    end;
  end;
end;

-- Power switch
ruleset u : tile_t do
  rule "power switch"
    psw[u] != ctl.preq[u]
  ==>
  begin
    psw[u] := ctl.preq[u];
    if psw[u] then
      assert tile_idle(u) "power removed from a busy tile";
      for k : bank_t do
        assert reqnet[u][k].cnt = 0 "power removed with requests in flight";
      end;
      clear_tile(u);
      tiles[u].run  := R_OFF;
      tiles[u].gclk := true;
      tiles[u].ack  := 0;
    else
      tiles[u].run := R_RESET;
      tiles[u].ack := 0;
    end;
  end;
end;

-- ============================================================================
-- Tiles
-- ============================================================================

ruleset u : tile_t do
  rule "tile samples quiesce"
    tile_live(u) & tiles[u].qin != ctl.qout[u]
  ==>
  begin
    tiles[u].qin := ctl.qout[u];
  end;

  rule "tile samples configuration"
    tile_live(u) & !ctl.rst[u]
    & (isundefined(tiles[u].cfg.epoch) | tiles[u].cfg != ctl.tcfg[u])
  ==>
  begin
    if !isundefined(tiles[u].cfg.epoch) then
      if tiles[u].cfg.part != ctl.tcfg[u].part | tiles[u].cfg.banks != ctl.tcfg[u].banks then
        assert tile_idle(u) & tiles[u].qin "configuration changed under a running tile";
      end;
    end;
    tiles[u].cfg := ctl.tcfg[u];
    tiles[u].ack := ctl.tcfg[u].epoch;
  end;

  rule "tile in reset"
    tiles[u].run != R_OFF & tiles[u].run != R_RESET & ctl.rst[u]
  ==>
  begin
    assert tile_idle(u) "reset of a busy tile";
    clear_tile(u);
    tiles[u].run := R_RESET;
    tiles[u].ack := 0;
  end;
end;

function can_issue(u : tile_t) : boolean;
begin
  return tiles[u].run = R_RUN & !tiles[u].gclk & !tiles[u].qin
         & !isundefined(tiles[u].cfg.epoch)
         & !tiles[u].busy0 & !tiles[u].busy2;
end;

ruleset u : tile_t; k : bank_t do
  rule "tile amo"
    can_issue(u) & tiles[u].cfg.banks[k] & u = 0 & MENU <= 2
  ==>
  begin
    tiles[u].busy0 := true;
    tiles[u].op0   := OP_AMO;
    tiles[u].bank0 := k;
    push_req(u, k, OP_AMO, 0);
  end;

  rule "tile lr"
    can_issue(u) & tiles[u].cfg.banks[k] & u = 1 & MENU <= 2
  ==>
  begin
    tiles[u].busy0 := true;
    tiles[u].op0   := OP_LR;
    tiles[u].bank0 := k;
    tiles[u].resv  := true;
    tiles[u].rbank := k;
    push_req(u, k, OP_LR, 0);
  end;

  rule "tile sc"
    can_issue(u) & tiles[u].cfg.banks[k] & tiles[u].resv
  ==>
  begin
    -- The core reservation is consumed by every SC
    if tiles[u].rbank = k then
      tiles[u].busy0 := true;
      tiles[u].op0   := OP_SC;
      tiles[u].bank0 := k;
      push_req(u, k, OP_SC, 0);
    end;
    tiles[u].resv := false;
    undefine tiles[u].rbank;
  end;

  rule "tile store"
    can_issue(u) & tiles[u].cfg.banks[k] & !tiles[u].busy1 & u = 0 & MENU != 2
  ==>
  begin
    tiles[u].busy1 := true;
    tiles[u].bank1 := k;
    tiles[u].done1 := false;
    push_req(u, k, OP_WR, 1);
  end;
end;

ruleset u : tile_t; s : sop_e do
  rule "tile sync access"
    can_issue(u)
    & (s = S_BAR | ((MENU = 3 | MENU = 5) & ((s = S_SEND & u = 0) | (s = S_RECV & u = 1))))
  ==>
  begin
    tiles[u].busy2 := true;
    tiles[u].sop   := s;
    assert !sreq[u].valid "second sync access in flight";
    sreq[u].valid := true;
    sreq[u].sop   := s;
  end;
end;

ruleset u : tile_t; g : tag_t do
  rule "tile receives response"
    rspnet[u][g].valid
  ==>
  begin
    if !tile_live(u) then
      error "response delivered to a tile that is not running";
    end;
    alias r : rspnet[u][g] do
      switch g
        case 0:
          if !tiles[u].busy0 then
            error "unexpected memory response";
          end;
          if r.st != ST_OK then
            error "memory access answered with an error";
          end;
          tiles[u].busy0 := false;
          undefine tiles[u].op0;
          undefine tiles[u].bank0;
        case 1:
          if !tiles[u].busy1 then
            error "unexpected store acknowledge";
          end;
          if r.st != ST_OK then
            error "store answered with an error";
          end;
          assert tiles[u].done1 "store acknowledged before it was performed";
          tiles[u].busy1 := false;
          undefine tiles[u].bank1;
          tiles[u].done1 := false;
        case 2:
          if !tiles[u].busy2 then
            error "unexpected sync answer";
          end;
          tiles[u].busy2 := false;
          undefine tiles[u].sop;
      end;
      r.valid := false;
      undefine r.st;
      undefine r.scok;
    end;
  end;
end;

-- ============================================================================
-- Banks
-- ============================================================================

ruleset k : bank_t do
  rule "bank samples configuration"
    banks[k].ack != ctl.bcfg[k].epoch
  ==>
  begin
    if banks[k].owner != ctl.bcfg[k].owner then
      for u : tile_t do
        banks[k].res[u] := false;
        if !isundefined(lrb[u]) then
          if lrb[u] = k then
            lrv[u] := false;
          end;
        end;
      end;
    end;
    banks[k].owner := ctl.bcfg[k].owner;
    banks[k].ack   := ctl.bcfg[k].epoch;
  end;
end;

ruleset u : tile_t; k : bank_t do
  rule "bank serves tile request"
    reqnet[u][k].cnt > 0
  ==>
  var r  : req_t;
      ok : boolean;
  begin
    r := reqnet[u][k].q[0];
    for i : slot_t do
      if i < QD - 1 then
        reqnet[u][k].q[i] := reqnet[u][k].q[i + 1];
      end;
    end;
    undefine reqnet[u][k].q[QD - 1];
    reqnet[u][k].cnt := reqnet[u][k].cnt - 1;

    if r.part != banks[k].owner then
      error "bank ownership check fired";
    end;

    -- Same-source order: an older store to this bank is performed first
    if r.op != OP_WR & tiles[u].busy1 then
      assert tiles[u].bank1 != k | tiles[u].done1 "access overtook an older store";
    end;

    ok := false;
    switch r.op
      case OP_WR:
        tiles[u].done1 := true;
        bank_write(k);
      case OP_AMO:
        bank_write(k);
      case OP_LR:
        banks[k].res[u] := true;
        lrv[u] := true;
        lrb[u] := k;
      case OP_SC:
        if banks[k].res[u] then
          assert lrv[u] & lrb[u] = k "SC succeeds after an intervening write";
          ok := true;
          bank_write(k);
        end;
        banks[k].res[u] := false;
    end;
    send_rsp(u, r.tag, ST_OK, ok);
  end;
end;

ruleset c : chan_t; k : bank_t do
  rule "bank serves DMA write"
    dma[c].rq & dma[c].bank = k
  ==>
  begin
    if banks[k].owner != c then
      error "bank ownership check fired on DMA";
    end;
    bank_write(k);
    dma[c].rq   := false;
    dma[c].busy := false;
    undefine dma[c].bank;
  end;
end;

-- ============================================================================
-- System port and DMA
-- ============================================================================

rule "system port samples configuration"
  sys.ack != ctl.sysep
==>
begin
  sys.owner := ctl.sysown;
  sys.ack   := ctl.sysep;
end;

ruleset c : chan_t do
  rule "DMA samples hold"
    dma[c].holdin != ctl.holdout[c]
  ==>
  begin
    dma[c].holdin := ctl.holdout[c];
  end;

end;

ruleset c : chan_t; k : bank_t do
  rule "DMA starts"
    !dma[c].busy & !dma[c].holdin & sys.owner[k] = c & MENU <= 2
  ==>
  begin
    dma[c].busy := true;
    dma[c].bank := k;
    dma[c].rq   := true;
  end;
end;

-- ============================================================================
-- Sync unit
-- ============================================================================

rule "sync samples configuration"
  sync.cfg != ctl.scfg
==>
var newep : boolean;
begin
  newep := sync.cfg.epoch != ctl.scfg.epoch;
  sync.cfg := ctl.scfg;
  if newep then
    for p : part_t do
      for u : tile_t do
        if PLAN_JOIN_NEXT_GEN then
          sync.bpart[p][u] := sync.bpart[p][u] & sync.cfg.valid[u] & sync.cfg.part[u] = p;
        else
          sync.bpart[p][u] := sync.cfg.valid[u] & sync.cfg.part[u] = p;
        end;
        if sync.barr[p][u] & !sync.bpart[p][u] then
          error "arrival of a leaving tile survived to the switch";
        end;
      end;
      barrier_try(p);
    end;
  end;
end;

ruleset u : tile_t do
  rule "sync withdraws parked operation"
    sync.cfg.drain[u] & sync.pend[u].kind != PN_NONE
  ==>
  begin
    if sync.pend[u].kind = PN_BAR then
      sync.barr[sync.pend[u].part][u]  := false;
      sync.early[sync.pend[u].part][u] := false;
    end;
    sync.pend[u].kind := PN_NONE;
    undefine sync.pend[u].part;
    sync_answer(u, ST_RETRY);
  end;

  rule "sync serves request"
    sreq[u].valid
  ==>
  var p : part_t;
      s : sop_e;
      done : boolean;
  begin
    s := sreq[u].sop;
    sreq[u].valid := false;
    undefine sreq[u].sop;

    if sync.pend[u].kind != PN_NONE then
      error "sync request while one is parked";
    end;
    if !sync.cfg.valid[u] then
      error "sync request from a tile outside every partition";
    end;

    if sync.cfg.drain[u] then
      sync_answer(u, ST_RETRY);
    else
      p := sync.cfg.part[u];
      switch s
        case S_BAR:
          sync.pend[u].kind := PN_BAR;
          sync.pend[u].part := p;
          if sync.bpart[p][u] then
            sync.barr[p][u] := true;
            barrier_try(p);
          elsif PLAN_JOIN_NEXT_GEN then
            sync.early[p][u] := true;
          else
            error "arrival from a member that is not a participant";
          end;
        case S_SEND:
          done := false;
          if !sync.mfull[p] then
            for v : tile_t do
              if !done & sync.pend[v].kind = PN_RECV & sync.pend[v].part = p then
                sync.pend[v].kind := PN_NONE;
                undefine sync.pend[v].part;
                sync_answer(v, ST_OK);
                done := true;
              end;
            end;
            if !done then
              sync.mfull[p] := true;
              mbox_put(p);
            end;
            sync_answer(u, ST_OK);
          else
            sync.pend[u].kind := PN_SEND;
            sync.pend[u].part := p;
          end;
        case S_RECV:
          if sync.mfull[p] then
            sync.mfull[p] := false;
            mbox_take(p);
            sync_answer(u, ST_OK);
            done := false;
            for v : tile_t do
              if !done & sync.pend[v].kind = PN_SEND & sync.pend[v].part = p then
                sync.pend[v].kind := PN_NONE;
                undefine sync.pend[v].part;
                sync.mfull[p] := true;
                mbox_put(p);
                sync_answer(v, ST_OK);
                done := true;
              end;
            end;
          else
            sync.pend[u].kind := PN_RECV;
            sync.pend[u].part := p;
          end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Start state: after array reset, every tile started by the host
-- ============================================================================

startstate "reset"
begin
  host_done := false;

  ctl.ph    := C_IDLE;
  ctl.epoch := 0;
  for u : tile_t do
    ctl.tab.part[u] := 0;
    ctl.tab.pwr[u]  := PW_ON;
  end;
  ctl.tab.owner[0] := 0;
  ctl.tab.owner[1] := 1;
  undefine ctl.nt;
  ctl.short := false;
  for u : tile_t do
    ctl.aff[u]    := false;
    ctl.rstnew[u] := false;
    ctl.wake[u]   := false;
    ctl.qout[u]   := false;
    ctl.qrep[u]   := false;
    ctl.qrt[u]    := false;
    ctl.clk[u]    := true;
    ctl.iso[u]    := false;
    ctl.rst[u]    := false;
    ctl.preq[u]   := false;
    make_tcfg(ctl.tcfg[u], ctl.tab, u, 0);
    ctl.scfg.valid[u] := true;
    ctl.scfg.part[u]  := 0;
    ctl.scfg.drain[u] := false;
    psw[u] := false;
  end;
  ctl.scfg.epoch := 0;
  for c : chan_t do
    ctl.affd[c]    := false;
    ctl.holdout[c] := false;
    ctl.idlerep[c] := true;
    ctl.hrt[c]     := false;
  end;
  for k : bank_t do
    ctl.bcfg[k].owner := ctl.tab.owner[k];
    ctl.bcfg[k].epoch := 0;
  end;
  ctl.sysown := ctl.tab.owner;
  ctl.sysep  := 0;

  for u : tile_t do
    tiles[u].run  := R_RUN;
    tiles[u].gclk := false;
    clear_tile(u);
    tiles[u].cfg  := ctl.tcfg[u];
    tiles[u].ack  := 0;
    sreq[u].valid := false;
    undefine sreq[u].sop;
    for k : bank_t do
      reqnet[u][k].cnt := 0;
      undefine reqnet[u][k].q;
    end;
    for g : tag_t do
      rspnet[u][g].valid := false;
      undefine rspnet[u][g].st;
      undefine rspnet[u][g].scok;
    end;
  end;

  for k : bank_t do
    banks[k].owner := ctl.tab.owner[k];
    banks[k].ack   := 0;
    for u : tile_t do
      banks[k].res[u] := false;
    end;
  end;

  for c : chan_t do
    dma[c].holdin := false;
    dma[c].busy   := false;
    undefine dma[c].bank;
    dma[c].rq     := false;
  end;

  sys.owner := ctl.tab.owner;
  sys.ack   := 0;

  sync.cfg := ctl.scfg;
  for p : part_t do
    sync.mfull[p] := false;
    mtok[p] := 0;
    for u : tile_t do
      sync.bpart[p][u] := ctl.scfg.valid[u] & ctl.scfg.part[u] = p;
      sync.barr[p][u]  := false;
      sync.early[p][u] := false;
    end;
  end;
  for u : tile_t do
    sync.pend[u].kind := PN_NONE;
    undefine sync.pend[u].part;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no flit for a stopped tile"
  forall u : tile_t do
    (exists g : tag_t do rspnet[u][g].valid end
     | exists k : bank_t do reqnet[u][k].cnt > 0 end
     | sreq[u].valid)
    -> tile_live(u)
  end;

invariant "unaffected tiles are never quiesced or held"
  forall u : tile_t do
    (ctl.qout[u] | ctl.rst[u] | ctl.scfg.drain[u])
    -> (ctl.aff[u] | ctl.wake[u] | ctl.tab.pwr[u] != PW_ON)
  end
  & forall c : chan_t do ctl.holdout[c] -> ctl.affd[c] end;

invariant "mailbox tokens match contents"
  forall p : part_t do (mtok[p] = 1) = sync.mfull[p] end;

invariant "barrier participants are the powered members"
  PLAN_JOIN_NEXT_GEN
  | forall p : part_t do forall u : tile_t do
      sync.bpart[p][u] = (sync.cfg.valid[u] & sync.cfg.part[u] = p)
    end end;

invariant "gated tiles are not sync members after the switch"
  ctl.ph = C_IDLE ->
    forall u : tile_t do sync.cfg.valid[u] = (ctl.tab.pwr[u] = PW_ON) | sync.cfg != ctl.scfg end;

-- Progress once the host stops writing commits
function tile_free(u : tile_t) : boolean;
begin
  return ctl.tab.pwr[u] != PW_ON
         | (tiles[u].run = R_RUN & !tiles[u].gclk & !tiles[u].qin & tile_idle(u));
end;

liveness "tiles, controller and DMA can all settle"
  !PROGRESS | !host_done
  | (ctl.ph = C_IDLE & tile_free(0) & tile_free(1)
     & forall c : chan_t do !dma[c].busy & !dma[c].holdin end);
