-- ============================================================================
-- jv_bank_rmw.m : Cycle model of the bank read-modify-write pipeline
-- ============================================================================

-- ============================================================================
-- Size and variants
-- ============================================================================
-- Bank 0 is modelled cycle by cycle with two words. Bank 1 holds one scratch
-- word and is modelled as an atomic server with its own reservations. Each
-- tile has one access outstanding; same-source order is the network's job.
-- A word holds one data bit, so a partial store writes the same bit as a full
-- store and only its path through the merge stage differs.
-- PLAN_BANK_ONLY_RESV removes the core reservation (reservations live only in
-- the banks). PLAN_NO_WORD_WAIT lets a younger access to a word pass an RMW
-- in flight. The shipped configuration keeps them false.

const
  NT  : 2;
  NW  : 2;
  QD  : 2;

  PLAN_BANK_ONLY_RESV : false;
  PLAN_NO_WORD_WAIT   : false;

type
  tile_t  : 0..NT-1;
  word_t  : 0..NW-1;
  cnt_t   : 0..QD;
  slot_t  : 0..QD-1;
  src_t   : 0..NT;       -- NT means no arrival this cycle
  addr_t  : 0..NW;       -- NW is the scratch word in bank 1
  mtag_t  : 0..1;

  op_e : enum {OP_RD, OP_WRF, OP_WRP, OP_AMO, OP_LR, OP_SC};

  data_t : record
    lo : boolean;
  end;

  req_t : record
    tile : tile_t;
    tag  : mtag_t;
    op   : op_e;
    word : word_t;
    wd   : boolean;
    exp  : data_t;       -- expected read data from the reference
    expok : boolean;     -- expected SC result from the reference
    scok : boolean;      -- SC result decided in the read stage
    rd   : data_t;       -- SRAM read data in the merge stage
  end;

  stage_t : record
    valid : boolean;
    r     : req_t;
  end;

  wb_t : record
    valid : boolean;
    word  : word_t;
    d     : data_t;
  end;

  rsp_t : record
    valid : boolean;
    d     : data_t;
    ok    : boolean;
    exp   : data_t;
    expok : boolean;
    op    : op_e;
  end;

  fifo_t : record
    cnt : cnt_t;
    q   : array [slot_t] of req_t;
  end;

  tile_s : record
    busy0 : boolean;
    addr0 : addr_t;
    op0   : op_e;
    busy1 : boolean;
    resv  : boolean;
    raddr : addr_t;
    -- ghost: the reservation the ISA gives this hart
    gres  : boolean;
    gaddr : addr_t;
    gclean : boolean;
    scallow : boolean;
  end;

var
  -- Bank 0 pipeline
  queue : fifo_t;
  rs    : stage_t;       -- read stage result register (merge stage input)
  wb    : wb_t;          -- write-back stage
  orsp  : stage_t;       -- response register
  sram  : array [word_t] of data_t;
  res   : array [word_t] of array [tile_t] of boolean;

  -- Bank 1 scratch word
  s1res : array [tile_t] of boolean;

  -- Links and responses
  link  : array [tile_t] of fifo_t;
  s1req : array [tile_t] of stage_t;
  rsp   : array [tile_t] of array [mtag_t] of rsp_t;

  tiles : array [tile_t] of tile_s;

  -- Reference memory in bank order
  ref    : array [word_t] of data_t;
  refres : array [word_t] of array [tile_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function rmw(o : op_e) : boolean;
begin
  return o = OP_WRP | o = OP_AMO | o = OP_SC;
end;

function writes(o : op_e) : boolean;
begin
  return o = OP_WRF | o = OP_WRP | o = OP_AMO | o = OP_SC;
end;

procedure apply(var d : data_t; o : op_e; v : boolean);
begin
  switch o
    case OP_WRF:
      d.lo := v;
    case OP_WRP:
      d.lo := v;
    case OP_AMO:
      d.lo := !d.lo;
    case OP_SC:
      d.lo := v;
    else
  end;
end;

-- Ghost: a write performed to a word ends every reservation on it
procedure ghost_write(a : addr_t);
begin
  for t : tile_t do
    if tiles[t].gres & tiles[t].gaddr = a then
      tiles[t].gclean := false;
    end;
  end;
end;

procedure clear_req(var r : req_t);
begin
  undefine r;
end;

-- Reference: every request takes effect in arrival order
procedure reference(var r : req_t);
begin
  undefine r.expok;
  undefine r.exp;
  switch r.op
    case OP_RD:
      r.exp := ref[r.word];
    case OP_LR:
      r.exp := ref[r.word];
      refres[r.word][r.tile] := true;
    case OP_AMO:
      r.exp := ref[r.word];
      apply(ref[r.word], r.op, r.wd);
      for t : tile_t do refres[r.word][t] := false; end;
    case OP_SC:
      r.expok := refres[r.word][r.tile];
      if r.expok then
        apply(ref[r.word], r.op, r.wd);
        for t : tile_t do refres[r.word][t] := false; end;
      end;
      refres[r.word][r.tile] := false;
    else
      apply(ref[r.word], r.op, r.wd);
      for t : tile_t do refres[r.word][t] := false; end;
  end;
end;

function word_busy(w : word_t) : boolean;
begin
  if PLAN_NO_WORD_WAIT then
    return false;
  end;
  return (rs.valid & rmw(rs.r.op) & rs.r.word = w & (rs.r.op != OP_SC | rs.r.scok))
         | (wb.valid & wb.word = w);
end;

-- ============================================================================
-- Tiles
-- ============================================================================

procedure send(t : tile_t; g : mtag_t; o : op_e; a : addr_t; v : boolean);
begin
  if a = NW then
    assert !s1req[t].valid "bank 1 request slot busy";
    s1req[t].valid   := true;
    s1req[t].r.tile  := t;
    s1req[t].r.tag   := g;
    s1req[t].r.op    := o;
    s1req[t].r.wd    := v;
  else
    assert link[t].cnt < QD "link FIFO overflow";
    alias e : link[t].q[link[t].cnt] do
      e.tile := t;
      e.tag  := g;
      e.op   := o;
      e.word := a;
      e.wd   := v;
    end;
    link[t].cnt := link[t].cnt + 1;
  end;
end;

ruleset t : tile_t; a : addr_t do
  rule "tile LR"
    !tiles[t].busy0 & !tiles[t].busy1 & (a != NW | t = 0)
  ==>
  begin
    tiles[t].busy0 := true;
    tiles[t].addr0 := a;
    tiles[t].op0   := OP_LR;
    tiles[t].resv  := true;
    tiles[t].raddr := a;
    tiles[t].gres  := false;
    undefine tiles[t].gaddr;
    undefine tiles[t].gclean;
    send(t, 0, OP_LR, a, t = 1);
  end;

  rule "tile SC"
    !tiles[t].busy0 & !tiles[t].busy1 & (a != NW | t = 0)
  ==>
  begin
    -- ISA view: SC pairs with the hart's latest LR and ends it
    tiles[t].scallow := tiles[t].gres & tiles[t].gaddr = a & tiles[t].gclean;
    tiles[t].gres := false;
    undefine tiles[t].gaddr;
    undefine tiles[t].gclean;

    if PLAN_BANK_ONLY_RESV | (tiles[t].resv & tiles[t].raddr = a) then
      tiles[t].busy0 := true;
      tiles[t].addr0 := a;
      tiles[t].op0   := OP_SC;
      send(t, 0, OP_SC, a, t = 1);
    else
      undefine tiles[t].scallow;
    end;
    tiles[t].resv := false;
    undefine tiles[t].raddr;
  end;

  rule "tile store"
    !tiles[t].busy0 & !tiles[t].busy1 & a != NW
  ==>
  begin
    tiles[t].busy1 := true;
    send(t, 1, OP_WRF, a, t = 1);
  end;

  rule "tile partial store"
    !tiles[t].busy0 & !tiles[t].busy1 & a != NW
  ==>
  begin
    tiles[t].busy1 := true;
    send(t, 1, OP_WRP, a, t = 1);
  end;

  rule "tile AMO"
    !tiles[t].busy0 & !tiles[t].busy1 & a != NW
  ==>
  begin
    tiles[t].busy0 := true;
    tiles[t].addr0 := a;
    tiles[t].op0   := OP_AMO;
    send(t, 0, OP_AMO, a, false);
  end;
end;

ruleset t : tile_t; g : mtag_t do
  rule "tile takes response"
    rsp[t][g].valid
  ==>
  begin
    alias r : rsp[t][g] do
      if g = 0 then
        if !tiles[t].busy0 then
          error "unexpected response";
        end;
        switch r.op
          case OP_RD, OP_LR, OP_AMO:
            assert r.d = r.exp "read data differs from bank order";
          case OP_SC:
            assert r.ok = r.expok "SC result differs from the reservation rules";
            if r.ok then
              assert tiles[t].scallow
                "SC succeeded without a matching LR and no write since";
            end;
          else
            error "response for a store on the load tag";
        end;
        tiles[t].busy0 := false;
        undefine tiles[t].addr0;
        undefine tiles[t].op0;
        undefine tiles[t].scallow;
      else
        if !tiles[t].busy1 then
          error "unexpected store acknowledge";
        end;
        tiles[t].busy1 := false;
      end;
      undefine r;
      r.valid := false;
    end;
  end;
end;

-- ============================================================================
-- Bank 1: atomic server of the scratch word
-- ============================================================================

ruleset t : tile_t do
  rule "bank 1 serves"
    s1req[t].valid & !rsp[t][s1req[t].r.tag].valid
  ==>
  var ok : boolean;
  begin
    alias r : s1req[t].r do
      ok := false;
      switch r.op
        case OP_LR:
          s1res[t] := true;
          tiles[t].gres   := true;
          tiles[t].gaddr  := NW;
          tiles[t].gclean := true;
        case OP_SC:
          ok := s1res[t];
          if ok then
            for u : tile_t do s1res[u] := false; end;
            ghost_write(NW);
          end;
          s1res[t] := false;
        else
          error "unexpected request at bank 1";
      end;
      alias o : rsp[t][r.tag] do
        o.valid := true;
        o.op    := r.op;
        o.ok    := ok;
        o.expok := ok;
        o.d.lo  := false;
        o.exp   := o.d;
      end;
    end;
    undefine s1req[t].r;
    s1req[t].valid := false;
  end;
end;

-- ============================================================================
-- Bank 0: one clock cycle
-- ============================================================================
-- Order inside a cycle: response register, write-back, merge, read stage with
-- the arriving flit (an empty queue is bypassed).

ruleset src : src_t; ready : boolean do
  rule "bank 0 clock"
    (src = NT | link[src].cnt > 0)
    & (ready | orsp.valid)
    & (src != NT | queue.cnt > 0 | rs.valid | wb.valid | orsp.valid)
  ==>
  var port_busy : boolean;
      m_moves   : boolean;
      head      : req_t;
      nd        : data_t;
      go        : boolean;
  begin
    -- Response port
    if orsp.valid & ready then
      alias o : rsp[orsp.r.tile][orsp.r.tag] do
        if o.valid then
          error "second response for one tag";
        end;
        o.valid := true;
        o.op    := orsp.r.op;
        o.ok    := orsp.r.scok;
        if orsp.r.op = OP_SC then
          o.expok := orsp.r.expok;
        elsif orsp.r.op = OP_RD | orsp.r.op = OP_LR | orsp.r.op = OP_AMO then
          o.d   := orsp.r.rd;
          o.exp := orsp.r.exp;
        end;
      end;
      orsp.valid := false;
      undefine orsp.r;
    end;

    -- Write-back owns the SRAM port this cycle
    port_busy := wb.valid;
    if wb.valid then
      sram[wb.word] := wb.d;
      for t : tile_t do res[wb.word][t] := false; end;
      ghost_write(wb.word);
      wb.valid := false;
      undefine wb.word;
      undefine wb.d;
    end;

    -- Merge stage: AMO ALU and byte merge, response out
    m_moves := false;
    if rs.valid & !orsp.valid then
      m_moves := true;
      if rmw(rs.r.op) & (rs.r.op != OP_SC | rs.r.scok) then
        nd := rs.r.rd;
        apply(nd, rs.r.op, rs.r.wd);
        wb.valid := true;
        wb.word  := rs.r.word;
        wb.d     := nd;
      end;
      orsp.valid := true;
      orsp.r     := rs.r;
      if rs.r.op = OP_WRF | rs.r.op = OP_WRP | rs.r.op = OP_SC then
        undefine orsp.r.rd;
      end;
      rs.valid := false;
      undefine rs.r;
    end;

    -- Arrival, in bank order
    if src != NT then
      if queue.cnt < QD then
        head := link[src].q[0];
        for i : slot_t do
          if i < QD - 1 then
            link[src].q[i] := link[src].q[i + 1];
          end;
        end;
        undefine link[src].q[QD - 1];
        link[src].cnt := link[src].cnt - 1;
        reference(head);
        queue.q[queue.cnt] := head;
        queue.cnt := queue.cnt + 1;
      end;
    end;

    -- Read stage: one SRAM access for the queue head
    if queue.cnt > 0 & !port_busy & !rs.valid then
      head := queue.q[0];
      go := !word_busy(head.word);
      if go then
        for i : slot_t do
          if i < QD - 1 then
            queue.q[i] := queue.q[i + 1];
          end;
        end;
        undefine queue.q[QD - 1];
        queue.cnt := queue.cnt - 1;

        undefine head.scok;
        undefine head.rd;
        switch head.op
          case OP_RD, OP_AMO, OP_WRP:
            head.rd := sram[head.word];
          case OP_LR:
            head.rd := sram[head.word];
            res[head.word][head.tile] := true;
            tiles[head.tile].gres   := true;
            tiles[head.tile].gaddr  := head.word;
            tiles[head.tile].gclean := true;
          case OP_SC:
            head.scok := res[head.word][head.tile];
            res[head.word][head.tile] := false;
            if head.scok then
              head.rd := sram[head.word];
            end;
          case OP_WRF:
            nd := sram[head.word];
            apply(nd, OP_WRF, head.wd);
            sram[head.word] := nd;
            for t : tile_t do res[head.word][t] := false; end;
            ghost_write(head.word);
        end;
        if head.op != OP_SC then
          head.scok := false;
        end;
        rs.valid := true;
        rs.r     := head;
      end;
    end;
  end;
end;

-- Owner change while the bank and its links are empty, as the drain ensures
rule "bank 0 owner change"
  queue.cnt = 0 & !rs.valid & !wb.valid & !orsp.valid
  & forall t : tile_t do link[t].cnt = 0 & !(tiles[t].busy0 & tiles[t].addr0 != NW) end
==>
begin
  for w : word_t do
    for t : tile_t do
      res[w][t]    := false;
      refres[w][t] := false;
    end;
    ghost_write(w);
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  queue.cnt := 0;
  undefine queue.q;
  rs.valid := false;
  undefine rs.r;
  wb.valid := false;
  undefine wb.word;
  undefine wb.d;
  orsp.valid := false;
  undefine orsp.r;
  for w : word_t do
    sram[w].lo := false;
    ref[w] := sram[w];
    for t : tile_t do
      res[w][t] := false;
      refres[w][t] := false;
    end;
  end;
  for t : tile_t do
    s1res[t] := false;
    link[t].cnt := 0;
    undefine link[t].q;
    s1req[t].valid := false;
    undefine s1req[t].r;
    for g : mtag_t do
      undefine rsp[t][g];
      rsp[t][g].valid := false;
    end;
    tiles[t].busy0 := false;
    undefine tiles[t].addr0;
    undefine tiles[t].op0;
    tiles[t].busy1 := false;
    tiles[t].resv  := false;
    undefine tiles[t].raddr;
    tiles[t].gres  := false;
    undefine tiles[t].gaddr;
    undefine tiles[t].gclean;
    undefine tiles[t].scallow;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "reference and SRAM agree when the bank is empty"
  (queue.cnt = 0 & !rs.valid & !wb.valid)
  -> forall w : word_t do sram[w] = ref[w] end;

invariant "reservations agree with the reference when the bank is empty"
  (queue.cnt = 0 & !rs.valid & !wb.valid)
  -> forall w : word_t do forall t : tile_t do res[w][t] = refres[w][t] end end;

liveness "every access completes"
  !tiles[0].busy0 & !tiles[0].busy1 & !tiles[1].busy0 & !tiles[1].busy1;
