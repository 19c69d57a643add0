// ============================================================================
// tb_wait_pkg.sv : Shared counters of the flit wait monitors
// ============================================================================

package tb_wait_pkg;

  // ==========================================================================
  // Causes and sites
  // ==========================================================================
  typedef enum int {
    WAIT_OTHER_LINK,
    WAIT_OTHER_HOLD,
    WAIT_OTHER_CREDIT,
    WAIT_SEQUENCE,
    WAIT_OWN,
    WAIT_FREE,
    WAIT_NO_ROUTE
  } cause_e;

  localparam int N_CAUSES = 7;
  localparam int N_RUNS   = 2;
  localparam int N_NODES  = 16;

  typedef enum int {
    SITE_REQ_ROUTER,
    SITE_RSP_ROUTER,
    SITE_STOP_REQ,
    SITE_STOP_RSP,
    SITE_BANK
  } site_kind_e;

  localparam int N_KINDS     = 5;
  localparam int N_SITES     = N_NODES * N_KINDS;
  localparam int WINDOW_MAX  = 32768;
  localparam int NO_PART     = -1;

  // ==========================================================================
  // Set by the test
  // ==========================================================================
  // The monitors do nothing until a test sets active, so other tests do not
  // pay for them. It must be set while the mesh is empty, after a reset.
  bit  active       = 1'b0;
  bit  enable       = 1'b0;
  int  run          = 0;
  int  watched_part = 2;
  int  tile_part[N_NODES];
  time start_time   = 0;
  time clock_period = 2.5ns;

  // ==========================================================================
  // Counted by the monitors
  // ==========================================================================
  int unsigned     per_cycle [N_RUNS][WINDOW_MAX][N_CAUSES];
  longint unsigned per_site  [N_RUNS][N_SITES][N_CAUSES];
  longint unsigned unmatched     = 0;
  longint unsigned loose         = 0;
  longint unsigned stray_credits = 0;
  int              min_delay [N_KINDS] = '{default: 1 << 30};

  function automatic void clear_run(int which);
    for (int c = 0; c < WINDOW_MAX; c++) begin
      for (int k = 0; k < N_CAUSES; k++) per_cycle[which][c][k] = 0;
    end
    for (int s = 0; s < N_SITES; s++) begin
      for (int k = 0; k < N_CAUSES; k++) per_site[which][s][k] = 0;
    end
  endfunction

  function automatic void clear_all();
    clear_run(0);
    clear_run(1);
    unmatched     = 0;
    loose         = 0;
    stray_credits = 0;
    for (int k = 0; k < N_KINDS; k++) min_delay[k] = 1 << 30;
  endfunction

  // Cycle of the window, or -1 outside it
  function automatic int window_cycle();
    longint offset;
    if (!enable) return -1;
    offset = longint'(($time - start_time) / clock_period);
    return (offset >= 0 && offset < WINDOW_MAX) ? int'(offset) : -1;
  endfunction

  function automatic void count(int site, cause_e cause);
    int offset;
    offset = window_cycle();
    if (offset < 0) return;
    per_cycle[run][offset][int'(cause)]++;
    per_site[run][site][int'(cause)]++;
  endfunction

  function automatic longint unsigned span(int which, int first, int last, cause_e cause);
    longint unsigned sum;
    sum = 0;
    for (int c = first; c < last && c < WINDOW_MAX; c++) sum += per_cycle[which][c][int'(cause)];
    return sum;
  endfunction

  function automatic string cause_name(int cause);
    case (cause)
      WAIT_OTHER_LINK:   return "other-link";
      WAIT_OTHER_HOLD:   return "other-vc";
      WAIT_OTHER_CREDIT: return "other-credit";
      WAIT_SEQUENCE:     return "sequence";
      WAIT_OWN:          return "own";
      WAIT_FREE:         return "no-cause";
      default:           return "no-route";
    endcase
  endfunction

  function automatic string site_name(int site);
    string kind;
    case (site % N_KINDS)
      SITE_REQ_ROUTER: kind = "request router";
      SITE_RSP_ROUTER: kind = "response router";
      SITE_STOP_REQ:   kind = "stop, requests";
      SITE_STOP_RSP:   kind = "stop, responses";
      default:         kind = "bank";
    endcase
    return $sformatf("node %0d %s", site / N_KINDS, kind);
  endfunction

endpackage
