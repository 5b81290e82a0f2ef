module tb_ref;

  `include "rsd_defs.vh"

  parameter integer NUM_BANKS = 16;
  parameter integer QUEUE_DEPTH = 8;

  localparam int NB = NUM_BANKS;
  localparam int QD = QUEUE_DEPTH;
  localparam int COLS = RSD_CHUNK_COLS;
  localparam int HIST = 16;

  // Timing set of the specification in clocks (slot counts halved, rounded up)
  localparam int T_RAS = 13;
  localparam int T_RP = 6;
  localparam int T_RC = 18;
  localparam int T_RFCPB = 64;
  localparam int T_RFCAB = 140;
  localparam int T_XS = 144;
  localparam int T_CKESR = 6;
  localparam int XS_SLOTS = 288;
  localparam int REFI_SLOTS = 3120;

  int t_rrefd;  // clocks, 4 in the default set

  // Debt levels of the specification
  localparam int DEBT_FORCED = 6;
  localparam int DEBT_PULL_FLOOR = -7;
  localparam int DEBT_MIN = -8;
  localparam int DEBT_MAX = 8;
  localparam int DEBT_CEILING = 15;

  // Clocks that forced refresh yields after a forced REFpb or a REFab while a debt is out of range
  localparam int YIELD_CLOCKS = 1024;

  // tRFCab over tRREFD in slots of the default set, 280 / 7
  localparam int ENTRY_REFAB_BANKS = 40;

  // The fallback starts with more than this many banks at the forced level
  localparam int FALLBACK_BANKS = 8;

  // Check windows in clocks
  localparam int W_REQ = 5;  // a request may reflect state this old
  localparam int W_OUT = 3;  // status outputs follow within this time
  localparam int W_LIVE = 12;  // a due request must show within this time, a cancelled entry included
  localparam int SR_GRACE = 400;  // an entry under way may finish this long after the wish ends

  // CLOCK AND RESET
  bit clk = 1'b0;
  bit rst_n = 1'b0;
  longint now = 0;

  always #5 clk = ~clk;

  // DESIGN PORTS
  logic init_ref_enable;
  logic init_ref_forced;
  logic [7:0] temperature;
  logic [RSD_REFI_W-1:0] cfg_t_refi;
  logic [7:0] cfg_temp_2x;
  logic [7:0] cfg_temp_4x;
  logic [3:0] cfg_temp_hyst;
  logic [15:0] cfg_sr_idle;
  logic cfg_sr_req;
  logic [RSD_TIMER_W-1:0] cfg_t_xs;
  logic [QD*COLS-1:0] rq_rd_pend;
  logic [QD*RSD_BANK_W-1:0] rq_rd_bank;
  logic [QD*COLS-1:0] rq_wr_pend;
  logic [QD*RSD_BANK_W-1:0] rq_wr_bank;
  logic axi_outstanding;
  logic [NB-1:0] bk_open;
  logic [NB-1:0] bk_refpb_ok;
  logic bk_in_sr;
  logic sc_ref_ack;
  logic [RSD_ROW_CMD_W-1:0] sc_ref_cmd;
  logic [RSD_BANK_W-1:0] sc_ref_bank;
  wire ref_req_valid;
  wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;
  wire [RSD_BANK_W-1:0] ref_req_bank;
  wire ref_req_forced;
  wire [NB-1:0] ref_hold;
  wire ref_forced_any;
  wire [1:0] ref_rate;
  wire ref_in_sr;
  wire ref_sr_busy;
  wire ref_debt_err;

  rsd_ref #(
      .NUM_BANKS  (NB),
      .QUEUE_DEPTH(QD)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_ref_enable(init_ref_enable),
      .init_ref_forced(init_ref_forced),
      .temperature    (temperature),
      .cfg_t_refi     (cfg_t_refi),
      .cfg_temp_2x    (cfg_temp_2x),
      .cfg_temp_4x    (cfg_temp_4x),
      .cfg_temp_hyst  (cfg_temp_hyst),
      .cfg_sr_idle    (cfg_sr_idle),
      .cfg_sr_req     (cfg_sr_req),
      .cfg_t_xs       (cfg_t_xs),
      .rq_rd_pend     (rq_rd_pend),
      .rq_rd_bank     (rq_rd_bank),
      .rq_wr_pend     (rq_wr_pend),
      .rq_wr_bank     (rq_wr_bank),
      .axi_outstanding(axi_outstanding),
      .bk_open        (bk_open),
      .bk_refpb_ok    (bk_refpb_ok),
      .bk_in_sr       (bk_in_sr),
      .sc_ref_ack     (sc_ref_ack),
      .sc_ref_cmd     (sc_ref_cmd),
      .sc_ref_bank    (sc_ref_bank),
      .ref_req_valid  (ref_req_valid),
      .ref_req_cmd    (ref_req_cmd),
      .ref_req_bank   (ref_req_bank),
      .ref_req_forced (ref_req_forced),
      .ref_hold       (ref_hold),
      .ref_forced_any (ref_forced_any),
      .ref_rate       (ref_rate),
      .ref_in_sr      (ref_in_sr),
      .ref_sr_busy    (ref_sr_busy),
      .ref_debt_err   (ref_debt_err)
  );

  // ERRORS
  string test_name;
  int seed;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $display("ERROR clock %0d: %s", now, msg);
  endfunction

  // RANDOM SOURCE
  int unsigned rng_state = 32'h9e37_79b9;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic string cmd_name(int cmd);
    case (cmd)
      RSD_CMD_ACT: return "ACT";
      RSD_CMD_PRE: return "PRE";
      RSD_CMD_PREA: return "PREA";
      RSD_CMD_REFPB: return "REFpb";
      RSD_CMD_REFAB: return "REFab";
      RSD_CMD_MRS: return "MRS";
      RSD_CMD_SRE: return "SRE";
      default: return "SRX";
    endcase
  endfunction

  // TEST KNOBS
  // The scenario tasks set these, and the clock process reads them.
  int arrive_pct;  // chance of a new queue entry per clock
  int bank_weight[NB];  // relative chance that a new entry goes to a bank
  bit hog[NB];  // row-hit stream, traffic closes the bank only when it is idle
  int act_pct;  // chance of an ACT when a closed bank has entries
  bit act_allowed[NB];
  int serve_pct;  // chance per entry of a column per clock
  int conflict_pct;  // chance of a PRE of an open bank that still has entries
  int row_pct;  // chance that traffic takes the row slot from an unforced refresh
  int grant_pct;  // chance of granting a legal unforced refresh
  int idle_close;  // clocks before traffic closes an idle open row
  int update_pct;  // chance per clock of a PHY update, in tenths of a percent
  int update_min;
  int update_max;
  bit expect_debt_err;  // the test drives the debt out of range on purpose
  int temp_set;
  int temp_2x_set;
  int temp_4x_set;
  int hyst_set;
  int refi_set;
  bit sr_req_set;
  int sr_idle_set;
  int port_delay_min;  // clocks from the AXI handshake to the queue
  int port_delay_max;
  int port_tail_max;  // clocks from the last column to the response at the port
  int other_pct;  // chance per clock that the other PC's traffic starts, in tenths of a percent

  // SPECIFICATION MODEL
  int debt[NB];
  bit started;
  int elapsed;
  int mrate;
  bit in_sr;  // from the SRE on the port to the SRX on the port
  longint sre_time;
  longint srx_time;
  longint last_busy;
  longint last_sr_wanted;
  int ticks_since_paid;  // ticks since every debt was last at or below zero
  longint enabled_since_wanted;
  longint last_busy_old;
  bit busy_1;
  bit busy_2;
  bit latch;  // self-refresh wanted and no request since
  longint yield_until;  // last clock of the current yield
  bit err_seen;

  // statistics
  int ticks;
  int ticks_at[3];
  int n_refpb;
  int last_refpb_bank;
  int n_pull;
  int n_forced_refpb;
  int n_forced_pre;
  int n_prea;
  int n_refab;
  int n_sre;
  int n_srx;
  int n_updates;
  int n_rate_changes;
  int min_debt_seen;
  int max_debt_seen;
  longint debt_err_rise;
  longint model_err_time;
  longint last_tick_time;
  longint sre_log[$];

  // AXI PORT OF BOTH PCS
  // A request is handshaked at the port, reaches this PC's queue some clocks later and is
  // answered some clocks after its last column. Traffic of the other PC only keeps the port busy.
  typedef struct {
    longint due;
    int entry;
    int bank;
    bit [COLS-1:0] pend;
  } arrival_t;
  bit e_reserved[2*QD];
  arrival_t in_flight[$];
  bit snipe_armed;  // inject a request when the next SRE is requested
  int snipe_hold;  // and hold that SRE back for this many clocks
  int sre_hold_left;
  longint snipe_time;
  longint port_done_until;
  int other_left;
  bit port_busy;

  // HISTORY OF THE MODEL, ONE SLOT PER CLOCK
  int h_debt[HIST][NB];
  bit h_busy[HIST][NB];
  bit h_queued[HIST][NB];  // as the queue inputs show it
  bit h_open[HIST][NB];
  bit h_rok[HIST][NB];
  bit h_fb[HIST];
  bit h_en[HIST];
  bit h_due[HIST];
  bit h_valid[HIST];
  bit h_ack[HIST];
  bit h_insr[HIST];
  bit h_latch[HIST];
  bit h_recent[HIST];
  bit h_exit[HIST];
  bit h_range[HIST];
  bit h_port[HIST];
  bit h_yield[HIST];
  int h_owed[HIST];
  int h_rate[HIST];
  longint hist_start;

  function automatic int slot(longint t);
    return int'(t % HIST);
  endfunction

  function automatic bit window_ok(int span);
    return now - span >= hist_start;
  endfunction

  // BENCH SCHEDULER AND BANK STATE
  bit b_open[NB];
  longint b_act[NB];
  longint b_close[NB];
  longint b_refpb[NB];
  longint refpb_any;
  int refpb_any_bank;
  longint refab_time;
  bit b_in_sr;
  longint b_sre;
  longint b_srx;
  bit f_rok[NB];
  bit f_pre_ok[NB];
  bit f_prea_ok;
  bit f_refab_ok;
  bit f_srx_ok;

  // queue entries, reads then writes
  bit e_valid[2*QD];
  int e_bank[2*QD];
  bit [COLS-1:0] e_pend[2*QD];
  bit e_sticky[2*QD];  // never served, so its bank stays busy
  longint e_since[2*QD];  // clock the entry reached the queue
  longint max_entry_wait;

  // PHY updates and initialization, as rsd_init drives the enable
  localparam int INIT_RUN = 0;
  localparam int INIT_TABLE = 1;
  localparam int INIT_STOP = 2;
  localparam int INIT_OWN = 3;
  int init_state;
  int init_left;
  bit stop_traffic;

  function automatic bit bank_busy(int b);
    for (int e = 0; e < 2 * QD; e++) if (e_valid[e] && e_bank[e] == b && e_pend[e] != 0) return 1;
    return 0;
  endfunction

  function automatic bit queued_at_inputs(int b);
    for (int e = 0; e < QD; e++) begin
      if (rq_rd_pend[e*COLS+:COLS] != 0 && int'(rq_rd_bank[e*RSD_BANK_W+:RSD_BANK_W]) == b) return 1;
      if (rq_wr_pend[e*COLS+:COLS] != 0 && int'(rq_wr_bank[e*RSD_BANK_W+:RSD_BANK_W]) == b) return 1;
    end
    return 0;
  endfunction

  function automatic int forced_count();
    int n = 0;
    for (int b = 0; b < NB; b++) n += (debt[b] >= DEBT_FORCED);
    return n;
  endfunction

  function automatic bit yielding();
    return now <= yield_until;
  endfunction

  function automatic bit fallback_due();
    bit floor_hit = 0;
    for (int b = 0; b < NB; b++) floor_hit |= (debt[b] <= DEBT_MIN);
    return forced_count() > FALLBACK_BANKS && !floor_hit && !yielding();
  endfunction

  function automatic int interval();
    return refi_set >> (mrate + 1);
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < NB; b++) debt[b] = DEBT_FORCED;
    started = 0;
    elapsed = 0;
    mrate = 0;
    in_sr = 0;
    sre_time = -100000;
    srx_time = -100000;
    last_busy = now;
    last_busy_old = now;
    busy_1 = 0;
    busy_2 = 0;
    last_sr_wanted = -100000;
    enabled_since_wanted = 100000;
    ticks_since_paid = 0;
    latch = 0;
    yield_until = -1;
    max_entry_wait = 0;
    hist_start = now + 1;
    for (int b = 0; b < NB; b++) begin
      b_open[b] = 0;
      b_act[b] = -1000;
      b_close[b] = -1000;
      b_refpb[b] = -1000;
    end
    refpb_any = -1000;
    refpb_any_bank = 0;
    refab_time = -1000;
    b_in_sr = 0;
    b_sre = -1000;
    b_srx = -1000;
    for (int e = 0; e < 2 * QD; e++) begin
      e_valid[e] = 0;
      e_sticky[e] = 0;
      e_reserved[e] = 0;
    end
    in_flight.delete();
    snipe_armed = 0;
    sre_hold_left = 0;
    port_done_until = -1;
    other_left = 0;
    port_busy = 0;
    last_tick_time = -1000;
    init_state = INIT_TABLE;
    init_left = pick(20, 300);
    stop_traffic = 1;
  endfunction

  // RECORD THE MODEL FOR THE CLOCK THAT ENDS
  // Inputs change only by nonblocking updates at the clock edge, so the clock process reads the
  // values of the clock that ends, as the design does.
  function automatic void record();
    int s = slot(now);
    bit any_busy = 0;
    bit due = 0;
    bit range_ok = 1;
    h_owed[s] = 0;
    for (int b = 0; b < NB; b++) h_owed[s] += debt[b] >= 1;
    h_port[s] = axi_outstanding;
    h_yield[s] = yielding();
    for (int b = 0; b < NB; b++) begin
      h_debt[s][b] = debt[b];
      h_busy[s][b] = bank_busy(b);
      h_queued[s][b] = queued_at_inputs(b);
      h_open[s][b] = bk_open[b];
      h_rok[s][b] = bk_refpb_ok[b];
      any_busy |= h_busy[s][b];
      range_ok &= debt[b] >= DEBT_MIN && debt[b] <= DEBT_MAX;
    end
    h_fb[s] = fallback_due();
    h_en[s] = init_ref_enable;
    h_valid[s] = ref_req_valid;
    h_ack[s] = sc_ref_ack;
    // on the port, self-refresh runs from the clock of the SRE to the clock before the SRX
    h_insr[s] = (in_sr && !(sc_ref_ack && sc_ref_cmd == RSD_CMD_SRX)) ||
        (sc_ref_ack && sc_ref_cmd == RSD_CMD_SRE);
    h_rate[s] = mrate;
    h_range[s] = range_ok;
    // only a request in this PC's own queue wakes it
    h_exit[s] = in_sr && (any_busy || (!cfg_sr_req && cfg_sr_idle == 0));

    // self-refresh wish, a software request or the idle timeout with nothing queued and nothing
    // outstanding at the port
    any_busy = any_busy || axi_outstanding;
    if (any_busy) last_busy = now;
    if (!in_sr && init_ref_enable && !any_busy &&
        (cfg_sr_req || (cfg_sr_idle != 0 && now - last_busy >= longint'(cfg_sr_idle)))) begin
      last_sr_wanted = now;
      latch = 1;
    end
    if (any_busy || in_sr) latch = 0;
    h_latch[s] = latch;
    // The unit sees the queues a clock or two late, so a wish that a new request ends at once
    // still allows an entry to start.
    if (!in_sr && init_ref_enable && (!busy_1 || !busy_2) &&
        (cfg_sr_req || (cfg_sr_idle != 0 && now - last_busy_old >= longint'(cfg_sr_idle))))
      enabled_since_wanted = 0;
    if (busy_2) last_busy_old = now - 2;
    busy_2 = busy_1;
    busy_1 = any_busy;
    // time with refresh disabled does not count, because no entry step can go out then
    if (latch) enabled_since_wanted = 0;
    else if (init_ref_enable) enabled_since_wanted++;
    h_recent[s] = enabled_since_wanted <= SR_GRACE;

    // work that must bring a request
    if (in_sr) begin
      due = h_exit[s];
    end else if (h_fb[s]) begin
      due = 1;
    end else if (init_ref_forced) begin
      // during an update only the forced level, and an entry with nothing owed
      bit owed_any = 0;
      for (int b = 0; b < NB; b++) begin
        if (debt[b] >= DEBT_FORCED && !yielding() && (bk_open[b] || bk_refpb_ok[b])) due = 1;
        if (debt[b] >= 1) owed_any = 1;
      end
      if (latch && !owed_any) due = 1;
    end else begin
      bit owed_waiting = 0;
      bit forced_waiting = 0;
      // a forced bank that is closed and not ready lets only forced refresh bring a request
      for (int b = 0; b < NB; b++) begin
        if (debt[b] >= DEBT_FORCED && !bk_open[b] && !bk_refpb_ok[b] && !yielding()) forced_waiting = 1;
      end
      for (int b = 0; b < NB; b++) begin
        if (debt[b] >= DEBT_FORCED && bk_open[b] && !yielding()) due = 1;
        if (debt[b] >= (forced_waiting ? DEBT_FORCED : 1) && !bk_open[b] && bk_refpb_ok[b]) due = 1;
        if (!forced_waiting && !latch && !h_busy[s][b] && debt[b] > DEBT_PULL_FLOOR && !bk_open[b] &&
            bk_refpb_ok[b])
          due = 1;
        // an entry waits for an owed bank to close, or to become ready, before it pays
        if (debt[b] >= 1 && (bk_open[b] || !bk_refpb_ok[b])) owed_waiting = 1;
      end
      // with nothing owed an entry closes the banks and issues SRE
      if (latch && !owed_waiting) due = 1;
    end
    h_due[s] = due && init_ref_enable;
  endfunction

  // WINDOW HELPERS
  function automatic bit ever_debt_at_least(int b, int level, int span);
    for (int k = 0; k <= span; k++) if (h_debt[slot(now-k)][b] >= level) return 1;
    return 0;
  endfunction

  function automatic bit ever_debt_below(int b, int level, int span);
    for (int k = 0; k <= span; k++) if (h_debt[slot(now-k)][b] < level) return 1;
    return 0;
  endfunction

  function automatic int max_debt(int b, int span);
    int m = -100;
    for (int k = 0; k <= span; k++) if (h_debt[slot(now-k)][b] > m) m = h_debt[slot(now-k)][b];
    return m;
  endfunction

  function automatic int min_debt(int b, int span);
    int m = 100;
    for (int k = 0; k <= span; k++) if (h_debt[slot(now-k)][b] < m) m = h_debt[slot(now-k)][b];
    return m;
  endfunction

  function automatic bit ever_idle(int b, int span);
    for (int k = 0; k <= span; k++) if (!h_busy[slot(now-k)][b]) return 1;
    return 0;
  endfunction

  function automatic int max_owed(int span);
    int m = 0;
    for (int k = 0; k <= span; k++) if (h_owed[slot(now-k)] > m) m = h_owed[slot(now-k)];
    return m;
  endfunction

  function automatic bit ever_yield(int span);
    for (int k = 0; k <= span; k++) if (h_yield[slot(now-k)]) return 1;
    return 0;
  endfunction

  function automatic bit steady_yield(int span);
    for (int k = 0; k <= span; k++) if (!h_yield[slot(now-k)]) return 0;
    return 1;
  endfunction

  function automatic bit ever_fb(int span);
    for (int k = 0; k <= span; k++) if (h_fb[slot(now-k)]) return 1;
    return 0;
  endfunction

  function automatic bit steady_fb(int span);
    for (int k = 0; k <= span; k++) if (!h_fb[slot(now-k)]) return 0;
    return 1;
  endfunction

  function automatic bit ever_sr_activity(int span);
    for (int k = 0; k <= span; k++) begin
      if (h_latch[slot(now-k)] || h_recent[slot(now-k)] || h_insr[slot(now-k)]) return 1;
    end
    return 0;
  endfunction

  function automatic bit steady_latch(int span);
    for (int k = 0; k <= span; k++) if (!h_latch[slot(now-k)]) return 0;
    return 1;
  endfunction

  function automatic bit ever_exit(int span);
    for (int k = 0; k <= span; k++) if (h_exit[slot(now-k)]) return 1;
    return 0;
  endfunction

  // CHECKS OF THE REQUEST OF THE CLOCK THAT ENDS
  function automatic void check_request();
    int b = int'(ref_req_bank);
    int cmd = int'(ref_req_cmd);
    if (!ref_req_valid) return;
    if (!init_ref_enable) begin
      fail("refresh request while refresh is disabled");
      return;
    end
    if (!window_ok(W_REQ + 2)) return;
    if (in_sr && cmd != RSD_CMD_SRX) begin
      fail($sformatf("%s requested in self-refresh", cmd_name(cmd)));
      return;
    end
    // during an update only refresh at the forced level, and the fallback, may be requested
    if (init_ref_forced) begin
      if ((cmd == RSD_CMD_REFPB || cmd == RSD_CMD_PRE) && b < NB &&
          (!ever_debt_at_least(b, DEBT_FORCED, W_REQ) || (cmd == RSD_CMD_REFPB && !ref_req_forced)))
        fail($sformatf("%s of bank %0d below the forced level during an update", cmd_name(cmd), b));
      if (cmd == RSD_CMD_REFAB && !ever_fb(W_REQ)) fail("REFab without the fallback during an update");
    end
    case (cmd)
      RSD_CMD_REFPB: begin
        if (b >= NB) begin
          fail($sformatf("REFpb to bank %0d, beyond NUM_BANKS", b));
          return;
        end
        if (max_debt(b, W_REQ) <= 0) begin
          if (!ever_idle(b, W_REQ + 2)) fail($sformatf("pull-in REFpb of busy bank %0d", b));
          if (steady_fb(W_REQ)) fail($sformatf("pull-in REFpb of bank %0d while a REFab is due", b));
          if (steady_latch(W_REQ))
            fail($sformatf("pull-in REFpb of bank %0d during self-refresh entry", b));
        end
        if (ref_req_forced && !ever_debt_at_least(b, DEBT_FORCED, W_REQ) && !ever_sr_activity(W_REQ))
          fail($sformatf("REFpb of bank %0d marked forced below the forced level", b));
        if (!ref_req_forced && !ever_debt_below(b, DEBT_FORCED, W_REQ) && !ever_yield(W_REQ))
          fail($sformatf("REFpb of forced bank %0d not marked forced", b));
        check_priority(b, cmd);
      end
      RSD_CMD_PRE: begin
        if (b < NB) check_priority(b, cmd);
        if (b >= NB) fail($sformatf("PRE to bank %0d, beyond NUM_BANKS", b));
        else if (!ever_debt_at_least(b, DEBT_FORCED, W_REQ) &&
                 !(ever_sr_activity(W_REQ) && ever_debt_at_least(b, 1, W_REQ)))
          fail($sformatf("refresh PRE of bank %0d below the forced level", b));
        if (!ref_req_forced) fail("refresh PRE not marked forced");
        if (steady_yield(W_REQ)) fail($sformatf("refresh PRE of bank %0d during a yield", b));
      end
      RSD_CMD_PREA, RSD_CMD_REFAB: begin
        if (!ever_fb(W_REQ) && !ever_sr_activity(W_REQ))
          fail($sformatf("%s without more than %0d banks forced", cmd_name(cmd), FALLBACK_BANKS));
        // an entry pays with REFab only while more than tRFCab over tRREFD banks owe
        if (cmd == RSD_CMD_REFAB && !ever_fb(W_REQ) && max_owed(W_REQ) <= ENTRY_REFAB_BANKS)
          fail($sformatf("REFab of an entry with at most %0d banks owed", max_owed(W_REQ)));
        if (steady_fb(W_REQ) && !ref_req_forced)
          fail($sformatf("all-bank fallback %s not marked forced", cmd_name(cmd)));
      end
      RSD_CMD_SRE: begin
        if (!ever_sr_activity(W_REQ)) fail("SRE requested without a self-refresh request or idle time");
      end
      RSD_CMD_SRX: begin
        if (!in_sr) fail("SRX requested outside self-refresh");
        else if (!ever_exit(W_REQ + 2)) fail("SRX requested with no queued request and no exit by software");
      end
      default: fail($sformatf("refresh unit requested %s", cmd_name(cmd)));
    endcase
  endfunction

  // REFpb ORDER
  // A request of this clock was picked from the debts of three clocks ago, which already hold the
  // commands and ticks of four clocks ago, from the bank states of three clocks ago and from the
  // queue inputs of four clocks ago. Forced banks come first, then owed banks with no queued request,
  // then busy owed banks, each class by the highest debt with ties to the lowest index. Banks that
  // are candidates both in normal operation and while an entry pays are compared, and pull-ins
  // only against a pulled-in pick.
  int priority_checks;

  function automatic int pick_class(int debt_value, bit busy);
    if (debt_value >= DEBT_FORCED) return 2;
    if (debt_value >= 1 && !busy) return 1;
    return 0;
  endfunction

  function automatic void check_priority(int b, int cmd);
    int s = slot(now - 3);
    int sb = slot(now - 4);
    // a debt above +8 ranks as +8
    int db = h_debt[s][b] > DEBT_MAX ? DEBT_MAX : h_debt[s][b];
    int class_b = pick_class(db, h_queued[sb][b]);
    bit pull_pick = db <= 0;
    if (!window_ok(5)) return;
    if (cmd == RSD_CMD_PRE && !h_open[s][b]) fail($sformatf("PRE of bank %0d, closed when picked", b));
    if (cmd == RSD_CMD_REFPB && (h_open[s][b] || !h_rok[s][b]))
      fail($sformatf("REFpb of bank %0d, not ready when picked", b));
    priority_checks++;
    for (int c = 0; c < NB; c++) begin
      int dc = h_debt[s][c] > DEBT_MAX ? DEBT_MAX : h_debt[s][c];
      int class_c = pick_class(dc, h_queued[sb][c]);
      bit owed_cand = (dc >= DEBT_FORCED && h_open[s][c] && !h_yield[s]) ||
          (dc >= 1 && !h_open[s][c] && h_rok[s][c]);
      bit pull_cand = dc >= DEBT_PULL_FLOOR + 1 && !h_queued[sb][c] && !h_open[s][c] && h_rok[s][c];
      if (c == b || !(owed_cand || (pull_pick && pull_cand))) continue;
      if (class_c > class_b || (class_c == class_b && (dc > db || (dc == db && c < b)))) begin
        fail($sformatf("%s to bank %0d at debt %0d (%s) while bank %0d at debt %0d (%s) was a candidate",
                       cmd_name(cmd), b, db, h_queued[sb][b] ? "busy" : "idle", c, dc,
                       h_queued[sb][c] ? "busy" : "idle"));
        return;
      end
    end
  endfunction

  // CHECKS OF THE STATUS OUTPUTS
  function automatic void check_status();
    bit all_forced = 1;
    bit none_forced = 1;
    bit allowance;
    bit rate_stable = 1;
    bit rate_seen = 0;
    bit all_out = 1;
    bit all_in = 1;
    int r;
    if (!window_ok(W_OUT + 2)) return;

    // forced level and holds
    for (int k = 0; k <= W_OUT; k++) begin
      bit any = 0;
      for (int b = 0; b < NB; b++) any |= h_debt[slot(now-k)][b] >= DEBT_FORCED && !h_yield[slot(now-k)];
      all_forced &= any;
      none_forced &= !any;
    end
    if (all_forced && !ref_forced_any) fail("ref_forced_any low with a bank at the forced level");
    if (none_forced && ref_forced_any) fail("ref_forced_any high with no bank at the forced level");
    allowance = ever_fb(W_OUT) || ever_sr_activity(W_OUT);
    for (int b = 0; b < NB; b++) begin
      if (!ever_debt_below(b, DEBT_FORCED, W_OUT) && !ever_yield(W_OUT) && !ref_hold[b])
        fail($sformatf("forced bank %0d not held", b));
      if (steady_yield(W_OUT) && !allowance && ref_hold[b])
        fail($sformatf("bank %0d held during a yield", b));
      if (!ever_debt_at_least(b, DEBT_FORCED, W_OUT) && !allowance && ref_hold[b])
        fail($sformatf("bank %0d held below the forced level", b));
    end
    if (steady_fb(W_OUT) && ref_hold != {NB{1'b1}}) fail("all-bank fallback due and not every bank held");

    // rate
    r = h_rate[slot(now)];
    for (int k = 0; k <= W_OUT; k++) begin
      if (h_rate[slot(now-k)] != r) rate_stable = 0;
      if (h_rate[slot(now-k)] == int'(ref_rate)) rate_seen = 1;
    end
    if (rate_stable && int'(ref_rate) != r)
      fail($sformatf("refresh rate %0d, the temperature gives %0d", ref_rate, r));
    else if (!rate_seen) fail($sformatf("refresh rate %0d not the model's in the last clocks", ref_rate));

    // self-refresh status
    if (h_insr[slot(now)] && h_insr[slot(now-1)] && !ref_in_sr) fail("ref_in_sr low in self-refresh");
    if (!h_insr[slot(now)] && !h_insr[slot(now-1)] && ref_in_sr) fail("ref_in_sr high outside self-refresh");
    if (in_sr && !ref_sr_busy) fail("ref_sr_busy low in self-refresh");
    if (!in_sr && now - srx_time >= 1 && now - srx_time <= T_XS - 2 && !ref_sr_busy)
      fail("ref_sr_busy low within tXS of the SRX");
    if (!in_sr && !ever_sr_activity(W_OUT) && !latch && now - srx_time > T_XS + 4 && ref_sr_busy)
      fail("ref_sr_busy high with no self-refresh under way");

    // debt error
    for (int k = 0; k <= 2; k++) begin
      all_out &= !h_range[slot(now-k)];
      all_in &= h_range[slot(now-k)];
    end
    if (all_out && !ref_debt_err) fail("ref_debt_err low with a debt outside -8..+8");
    if (all_in && ref_debt_err) fail("ref_debt_err high with every debt inside -8..+8");
    if (ref_debt_err && debt_err_rise < 0) debt_err_rise = now;
  endfunction

  function automatic string describe_due();
    if (in_sr) return "no SRX request with a queued request or the self-refresh request dropped";
    if (fallback_due())
      return $sformatf("no PREA or REFab request with more than %0d banks forced", FALLBACK_BANKS);
    for (int b = 0; b < NB; b++) begin
      if (debt[b] >= DEBT_FORCED && bk_open[b] && !yielding())
        return $sformatf("no PRE request for open forced bank %0d", b);
      if (debt[b] >= 1 && !bk_open[b] && bk_refpb_ok[b])
        return $sformatf("no request with bank %0d owed %0d and ready", b, debt[b]);
    end
    if (latch) return "no self-refresh entry request while it is wanted";
    return "no pull-in request with an idle bank above -7 and ready";
  endfunction

  function automatic void check_liveness();
    if (!window_ok(W_LIVE + 2)) return;
    for (int k = 0; k < W_LIVE; k++) begin
      int s = slot(now - k);
      if (!h_due[s] || h_valid[s] || h_ack[s] || !h_en[s]) return;
    end
    fail(describe_due());
  endfunction

  // PORT COMMAND, TICK AND RATE OF THE CLOCK THAT ENDS
  function automatic void apply_clock();
    bit tick = 0;
    int cmd = int'(sc_ref_cmd);
    int b = int'(sc_ref_bank);
    bit was_in_sr = in_sr;
    int next_rate;

    // Intervals run from the first enable and restart from zero at each tick. A rate change
    // gives the interval under way its new length, so an interval that has already run longer
    // ends with a single tick.
    if (!started) begin
      if (init_ref_enable) begin
        started = 1;
        elapsed = 0;
      end
    end else begin
      elapsed++;
      if (elapsed >= interval()) begin
        tick = 1;
        elapsed = 0;
      end
    end

    // A REFpb of a forced bank or a REFab outside a yield, after a clock with a debt out of range,
    // starts a yield.
    if (sc_ref_ack && window_ok(2) && !h_range[slot(now-1)] && !yielding() &&
        (cmd == RSD_CMD_REFAB || (cmd == RSD_CMD_REFPB && b < NB && h_debt[slot(now-1)][b] >= DEBT_FORCED)))
      yield_until = now + YIELD_CLOCKS;

    if (sc_ref_ack) begin
      case (cmd)
        RSD_CMD_REFPB: begin
          n_refpb++;
          last_refpb_bank = b;
          if (debt[b] <= 0) n_pull++;
          if (debt[b] >= DEBT_FORCED) n_forced_refpb++;
          debt[b]--;
          if (debt[b] < DEBT_PULL_FLOOR) fail($sformatf("REFpb took bank %0d to %0d", b, debt[b]));
        end
        RSD_CMD_REFAB: begin
          n_refab++;
          for (int c = 0; c < NB; c++) begin
            if (debt[c] <= DEBT_MIN) fail($sformatf("REFab with bank %0d at %0d", c, debt[c]));
            debt[c]--;
          end
        end
        RSD_CMD_PRE: n_forced_pre++;
        RSD_CMD_PREA: n_prea++;
        RSD_CMD_SRE: begin
          // Only a tick in the two clocks before the SRE may still be owed.
          int allowed = (now - last_tick_time <= 2) ? 1 : 0;
          n_sre++;
          for (int c = 0; c < NB; c++) begin
            if (debt[c] > allowed) fail($sformatf("SRE with bank %0d still owed %0d", c, debt[c]));
          end
          // No request handshaked two clocks before the SRE is still outstanding, and none is
          // in the queue.
          if (h_port[slot(now-1)])
            fail("SRE after a clock with a request outstanding at the AXI port");
          for (int c = 0; c < NB; c++) begin
            if (h_busy[slot(now-2)][c]) begin
              fail($sformatf("SRE with a request of bank %0d in the queue", c));
              break;
            end
          end
          in_sr = 1;
          sre_time = now;
          sre_log.push_back(now);
        end
        RSD_CMD_SRX: begin
          n_srx++;
          for (int c = 0; c < NB; c++) debt[c] = 0;
          in_sr = 0;
          srx_time = now;
          // ticks count again from the SRX
          elapsed = 0;
          last_busy = now;
          last_busy_old = now;
        end
        default: fail($sformatf("bench acked %s", cmd_name(cmd)));
      endcase
    end

    // A tick from the SRE to the SRX, both included, adds nothing.
    if (tick) begin
      ticks++;
      ticks_at[mrate]++;
      ticks_since_paid++;
      if (!was_in_sr && !(sc_ref_ack && (cmd == RSD_CMD_SRE || cmd == RSD_CMD_SRX))) begin
        for (int c = 0; c < NB; c++) if (debt[c] < DEBT_CEILING) debt[c]++;
        last_tick_time = now;
      end
    end

    begin
      bit all_paid = 1;
      for (int c = 0; c < NB; c++) all_paid &= debt[c] <= 0;
      if (all_paid) ticks_since_paid = 0;
    end
    for (int c = 0; c < NB; c++) begin
      if (debt[c] < min_debt_seen) min_debt_seen = debt[c];
      if (debt[c] > max_debt_seen) max_debt_seen = debt[c];
      if (debt[c] > DEBT_MAX || debt[c] < DEBT_MIN) begin
        if (model_err_time < 0) model_err_time = now + 1;
        if (!expect_debt_err && !err_seen) begin
          err_seen = 1;
          fail($sformatf("bank %0d debt %0d outside -8..+8", c, debt[c]));
        end
      end
    end

    // rate, with hysteresis on the way down
    next_rate = mrate;
    case (mrate)
      0: begin
        if (temperature >= cfg_temp_4x) next_rate = 2;
        else if (temperature >= cfg_temp_2x) next_rate = 1;
      end
      1: begin
        if (temperature >= cfg_temp_4x) next_rate = 2;
        else if (int'(temperature) < int'(cfg_temp_2x) - int'(cfg_temp_hyst)) next_rate = 0;
      end
      default: begin
        if (int'(temperature) < int'(cfg_temp_2x) - int'(cfg_temp_hyst)) next_rate = 0;
        else if (int'(temperature) < int'(cfg_temp_4x) - int'(cfg_temp_hyst)) next_rate = 1;
      end
    endcase
    if (next_rate != mrate) n_rate_changes++;
    mrate = next_rate;
  endfunction

  // BANK FLAGS FOR A COMMAND IN CLOCK t
  function automatic void bank_flags(longint t);
    bit refpb_done = 1;
    bit all_closed_ready = 1;
    bit all_pre_ok = 1;
    for (int b = 0; b < NB; b++) begin
      bit closed_ready = !b_open[b] && t - b_close[b] >= T_RP && t - b_act[b] >= T_RC &&
          t - b_refpb[b] >= T_RFCPB && t - refab_time >= T_RFCAB && t - b_srx >= T_XS && !b_in_sr;
      f_rok[b] = closed_ready && (t - refpb_any >= t_rrefd || refpb_any_bank == b);
      f_pre_ok[b] = b_open[b] && t - b_act[b] >= T_RAS && !b_in_sr;
      if (t - b_refpb[b] < T_RFCPB) refpb_done = 0;
      all_closed_ready &= closed_ready;
      if (b_open[b] && !f_pre_ok[b]) all_pre_ok = 0;
    end
    f_prea_ok = all_pre_ok && refpb_done && t - refab_time >= T_RFCAB && !b_in_sr && t - b_srx >= T_XS;
    f_refab_ok = all_closed_ready && !b_in_sr;
    f_srx_ok = b_in_sr && t - b_sre >= T_CKESR;
  endfunction

  function automatic bit legal(int cmd, int b);
    case (cmd)
      RSD_CMD_PRE: return b < NB && f_pre_ok[b];
      RSD_CMD_PREA: return f_prea_ok;
      RSD_CMD_REFPB: return b < NB && f_rok[b];
      RSD_CMD_REFAB, RSD_CMD_SRE: return f_refab_ok;
      RSD_CMD_SRX: return f_srx_ok;
      default: return 0;
    endcase
  endfunction

  function automatic void bank_command(int cmd, int b, longint t);
    case (cmd)
      RSD_CMD_ACT: begin
        b_open[b] = 1;
        b_act[b]  = t;
      end
      RSD_CMD_PRE: begin
        if (b_open[b]) b_close[b] = t;
        b_open[b] = 0;
      end
      RSD_CMD_PREA: begin
        for (int c = 0; c < NB; c++) begin
          if (b_open[c]) b_close[c] = t;
          b_open[c] = 0;
        end
      end
      RSD_CMD_REFPB: begin
        b_refpb[b] = t;
        refpb_any = t;
        refpb_any_bank = b;
      end
      RSD_CMD_REFAB: refab_time = t;
      RSD_CMD_SRE: begin
        b_in_sr = 1;
        b_sre = t;
      end
      RSD_CMD_SRX: begin
        b_in_sr = 0;
        b_srx = t;
      end
      default: ;
    endcase
  endfunction

  // NEXT CLOCK: SCHEDULER, TRAFFIC AND INITIALIZATION
  logic next_ack;
  logic [RSD_ROW_CMD_W-1:0] next_cmd;
  logic [RSD_BANK_W-1:0] next_bank;
  logic next_enable;
  logic next_forced_only;

  // A row command of the queued traffic. Held banks and the bank of a forced refresh get no ACT,
  // as rsd_pc and rsd_sched arrange.
  function automatic int traffic_row(output int b_out);
    int cands[$];
    int kind[$];
    int i;
    bit forced_all = ref_req_valid && ref_req_forced &&
        (ref_req_cmd == RSD_CMD_PREA || ref_req_cmd == RSD_CMD_REFAB || ref_req_cmd == RSD_CMD_SRE);
    b_out = 0;
    if (stop_traffic || b_in_sr || forced_all) return -1;
    for (int b = 0; b < NB; b++) begin
      bit targeted = ref_req_valid && ref_req_forced && int'(ref_req_bank) == b &&
          (ref_req_cmd == RSD_CMD_PRE || ref_req_cmd == RSD_CMD_REFPB);
      bit busy = bank_busy(b);
      if (!b_open[b] && busy && f_rok[b] && !ref_hold[b] && !targeted && act_allowed[b] &&
          chance(act_pct)) begin
        cands.push_back(b);
        kind.push_back(RSD_CMD_ACT);
      end
      if (b_open[b] && f_pre_ok[b] &&
          ((!busy && now - b_act[b] >= idle_close) || (busy && !hog[b] && chance(conflict_pct)))) begin
        cands.push_back(b);
        kind.push_back(RSD_CMD_PRE);
      end
    end
    if (cands.size() == 0) return -1;
    i = int'(rnd() % cands.size());
    b_out = cands[i];
    return kind[i];
  endfunction

  function automatic void serve_columns();
    int served = 0;
    int start = int'(rnd() % (2 * QD));
    if (stop_traffic || b_in_sr) return;
    for (int k = 0; k < 2 * QD && served < RSD_NUM_SLOTS; k++) begin
      int e = (start + k) % (2 * QD);
      int b = e_bank[e];
      if (!e_valid[e] || e_pend[e] == 0 || e_sticky[e] || !b_open[b] || ref_hold[b]) continue;
      if (ref_req_valid && ref_req_forced && (ref_req_cmd == RSD_CMD_PREA ||
          (ref_req_cmd == RSD_CMD_PRE && int'(ref_req_bank) == b)))
        continue;
      if (!chance(serve_pct)) continue;
      for (int p = 0; p < COLS; p++) begin
        if (e_pend[e][p]) begin
          e_pend[e][p] = 1'b0;
          break;
        end
      end
      served++;
      if (e_pend[e] == 0) begin
        longint done = now + 1 + pick(0, port_tail_max);
        if (now + 1 - e_since[e] > max_entry_wait) max_entry_wait = now + 1 - e_since[e];
        e_valid[e] = 0;
        if (done > port_done_until) port_done_until = done;
      end
    end
  endfunction

  function automatic void arrive();
    int total = 0;
    int draw;
    int e;
    if (!chance(arrive_pct)) return;
    for (int b = 0; b < NB; b++) total += bank_weight[b];
    if (total == 0) return;
    e = int'(rnd() % (2 * QD));
    if (e_valid[e] || e_reserved[e]) return;
    draw = int'(rnd() % total);
    for (int b = 0; b < NB; b++) begin
      if (draw < bank_weight[b]) begin
        arrival_t a;
        a.due = now + 1 + pick(port_delay_min, port_delay_max);
        a.entry = e;
        a.bank = b;
        a.pend = COLS'(pick(1, (1 << COLS) - 1));
        e_reserved[e] = 1;
        in_flight.push_back(a);
        return;
      end
      draw -= bank_weight[b];
    end
  endfunction

  // Requests reach the queue at their due clock, and the port stays busy from the handshake to
  // the response.
  function automatic void port_step();
    bit any_valid = 0;
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      if (in_flight[i].due <= now + 1) begin
        int e = in_flight[i].entry;
        e_valid[e] = 1;
        e_bank[e] = in_flight[i].bank;
        e_pend[e] = in_flight[i].pend;
        e_since[e] = now + 1;
        e_reserved[e] = 0;
        in_flight.delete(i);
      end
    end
    if (other_left > 0) other_left--;
    if (other_pct > 0 && int'(rnd() % 1000) < other_pct) other_left = pick(5, 300);
    for (int e = 0; e < 2 * QD; e++) any_valid |= e_valid[e];
    port_busy = in_flight.size() > 0 || any_valid || now + 1 <= port_done_until || other_left > 0;
  endfunction

  function automatic void init_step();
    case (init_state)
      INIT_TABLE: begin
        next_enable = 0;
        next_forced_only = 0;
        stop_traffic = 1;
        init_left--;
        if (init_left <= 0) init_state = INIT_RUN;
      end
      INIT_RUN: begin
        next_enable = 1;
        next_forced_only = 0;
        stop_traffic = 0;
        if (update_pct > 0 && int'(rnd() % 1000) < update_pct) begin
          init_state = INIT_STOP;
          init_left = pick(4, 60);
          n_updates++;
        end
      end
      INIT_STOP: begin
        // The channel stops for the drain, only forced refresh may go out, and every forced
        // refresh goes out before the PHY owns it.
        next_enable = 1;
        next_forced_only = 1;
        stop_traffic = 1;
        if (init_left > 0) init_left--;
        if (init_left <= 0 && !ref_forced_any && !fallback_due()) begin
          init_state = INIT_OWN;
          init_left  = pick(update_min, update_max);
        end
      end
      default: begin
        next_enable = 0;
        next_forced_only = 1;
        stop_traffic = 1;
        init_left--;
        if (init_left <= 0) init_state = INIT_RUN;
      end
    endcase
  endfunction

  // The scheduler takes a legal forced request at once and an unforced one when no queued row
  // command wants the slot, and never in the clock of an ack.
  function automatic void decide_next();
    int traffic_cmd;
    int traffic_bank;
    bit req_legal;
    next_ack = 0;
    next_cmd = RSD_ROW_CMD_W'(rnd());
    next_bank = RSD_BANK_W'(rnd());

    init_step();
    bank_flags(now + 1);
    req_legal = ref_req_valid && !sc_ref_ack && legal(int'(ref_req_cmd), int'(ref_req_bank));
    if (sre_hold_left > 0) sre_hold_left--;
    if (snipe_armed && req_legal && ref_req_cmd == RSD_CMD_SRE) begin
      snipe_armed = 0;
      snipe_time = now;
      sre_hold_left = snipe_hold;
      inject(pick(0, NB - 1), pick(0, 30));
    end
    if (ref_req_cmd == RSD_CMD_SRE && sre_hold_left > 0) req_legal = 0;
    traffic_cmd = traffic_row(traffic_bank);
    if (req_legal && ref_req_forced) begin
      next_ack = 1;
    end else if (traffic_cmd >= 0 && chance(row_pct)) begin
      next_cmd  = RSD_ROW_CMD_W'(traffic_cmd);
      next_bank = RSD_BANK_W'(traffic_bank);
      bank_command(traffic_cmd, traffic_bank, now + 1);
    end else if (req_legal && chance(grant_pct)) begin
      next_ack = 1;
    end
    if (next_ack) begin
      next_cmd  = ref_req_cmd;
      next_bank = ref_req_bank;
      bank_command(int'(ref_req_cmd), int'(ref_req_bank), now + 1);
    end
    serve_columns();
    arrive();
    port_step();
    bank_flags(now + 2);
  endfunction

  function automatic void drive_inputs();
    for (int e = 0; e < QD; e++) begin
      rq_rd_pend[e*COLS+:COLS] <= e_valid[e] ? e_pend[e] : '0;
      rq_rd_bank[e*RSD_BANK_W+:RSD_BANK_W] <= RSD_BANK_W'(e_valid[e] ? e_bank[e] : rnd() % NB);
      rq_wr_pend[e*COLS+:COLS] <= e_valid[QD+e] ? e_pend[QD+e] : '0;
      rq_wr_bank[e*RSD_BANK_W+:RSD_BANK_W] <= RSD_BANK_W'(e_valid[QD+e] ? e_bank[QD+e] : rnd() % NB);
    end
    for (int b = 0; b < NB; b++) begin
      bk_open[b] <= b_open[b];
      bk_refpb_ok[b] <= f_rok[b];
    end
    bk_in_sr <= b_in_sr;
    axi_outstanding <= port_busy;
    sc_ref_ack <= next_ack;
    sc_ref_cmd <= next_cmd;
    sc_ref_bank <= next_bank;
    init_ref_enable <= next_enable;
    init_ref_forced <= next_forced_only;
    temperature <= 8'(temp_set);
    cfg_temp_2x <= 8'(temp_2x_set);
    cfg_temp_4x <= 8'(temp_4x_set);
    cfg_temp_hyst <= 4'(hyst_set);
    cfg_t_refi <= RSD_REFI_W'(refi_set);
    cfg_sr_req <= sr_req_set;
    cfg_sr_idle <= 16'(sr_idle_set);
  endfunction

  longint trace_from = -1;
  longint trace_to = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      if (now >= trace_from && now <= trace_to)
        $display("TRACE %0d req %0d %s bank %0d forced %0d ack %0d %s port %0d latch %0d in_sr %0d state %0d found %0d top key %0d", now, ref_req_valid, cmd_name(int'(ref_req_cmd)), ref_req_bank, ref_req_forced, sc_ref_ack, cmd_name(int'(sc_ref_cmd)), axi_outstanding, latch, in_sr, dut.sr_state_q, dut.pick_found, dut.top_key_s2);
      record();
      check_request();
      check_status();
      check_liveness();
      apply_clock();
      decide_next();
      drive_inputs();
    end
  end

  // RESET
  // The reset is asserted between clock edges and lasts a few clocks. The design and the model
  // restart from the forced level, with refresh disabled until the table has run.
  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 0;
    now += 1;
    model_reset();
    bank_flags(now + 1);
    next_ack = 0;
    next_cmd = RSD_CMD_ACT;
    next_bank = 0;
    next_enable = 0;
    next_forced_only = 0;
    drive_inputs();
    repeat (length) @(negedge clk);
    rst_n = 1;
  endtask

  // SCENARIOS
  task automatic defaults();
    arrive_pct = 20;
    for (int b = 0; b < NB; b++) begin
      bank_weight[b] = 1;
      hog[b] = 0;
      act_allowed[b] = 1;
    end
    act_pct = 50;
    serve_pct = 40;
    conflict_pct = 2;
    row_pct = 50;
    grant_pct = 60;
    idle_close = 12;
    update_pct = 0;
    update_min = 20;
    update_max = 400;
    expect_debt_err = 0;
    temp_set = 40;
    temp_2x_set = 85;
    temp_4x_set = 95;
    hyst_set = 2;
    refi_set = REFI_SLOTS;
    t_rrefd = 4;
    sr_req_set = 0;
    sr_idle_set = 0;
    port_delay_min = 0;
    port_delay_max = 6;
    port_tail_max = 8;
    other_pct = 0;
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_debt(int b, int level, int limit);
    for (int n = 0; n < limit && debt[b] < level; n++) @(negedge clk);
    if (debt[b] < level) fail($sformatf("bank %0d never reached debt %0d", b, level));
  endtask

  task automatic wait_mid_interval();
    for (int n = 0; n < 20000 && elapsed != interval() / 2; n++) @(negedge clk);
  endtask

  // One entry per hogged bank that is never served keeps the bank busy and open.
  task automatic hog_banks(int count);
    for (int b = 0; b < NB; b++) begin
      bank_weight[b] = 0;
      hog[b] = b < count;
      if (b < count) begin
        e_valid[b] = 1;
        e_bank[b] = b;
        e_pend[b] = 4'b0011;
        e_sticky[b] = 1;
      end
    end
  endtask

  task automatic release_banks();
    for (int e = 0; e < 2 * QD; e++) begin
      if (e_sticky[e]) e_valid[e] = 0;
      e_sticky[e] = 0;
    end
    for (int b = 0; b < NB; b++) hog[b] = 0;
  endtask

  task automatic wait_ready();
    while (init_state == INIT_TABLE) @(negedge clk);
  endtask

  // TICKS AND RATES
  // Every bank has a queued request and stays closed, so nothing is pulled in and each tick owes
  // one REFpb per bank. A tick that comes early refreshes a busy bank with no debt, and one that
  // comes late leaves an owed bank without a request.
  task automatic test_ticks();
    int steps[19] = '{40, 84, 85, 90, 94, 95, 99, 94, 93, 92, 88, 86, 84, 83, 82, 96, 70, 95, 40};
    act_pct = 0;
    arrive_pct = 0;
    refi_set = 2000 + 8 * NB;
    for (int b = 0; b < NB; b++) begin
      e_valid[b] = 1;
      e_bank[b] = b;
      e_pend[b] = 4'b0101;
    end
    wait_ready();
    clocks(3000);
    foreach (steps[i]) begin
      temp_set = steps[i];
      clocks(300 + pick(0, 900));
    end
    // A rate change late in a long interval ends it at once, and the owed tick follows.
    temp_set = 40;
    clocks(3000);
    for (int n = 0; n < 20000 && elapsed < interval() - 300; n++) @(negedge clk);
    temp_set = 99;
    clocks(2000);
    temp_set = 40;
    clocks(1500);
    if (ticks_at[0] == 0 || ticks_at[1] == 0 || ticks_at[2] == 0) fail("a rate had no tick");
    if (n_rate_changes < 10) fail($sformatf("only %0d rate changes", n_rate_changes));
  endtask

  // PULL-IN OF IDLE BANKS
  task automatic test_pull_in();
    arrive_pct = 0;
    wait_ready();
    clocks(6000);
    wait_mid_interval();
    for (int b = 0; b < NB; b++) begin
      if (debt[b] != DEBT_PULL_FLOOR)
        fail($sformatf("idle bank %0d at debt %0d after the pull-in, expected -7", b, debt[b]));
    end
    temp_set = 99;
    clocks(8 * (refi_set >> 3) + 500);
    if (n_pull < NB * 7) fail($sformatf("only %0d pull-ins", n_pull));
  endtask

  // A LONG tRREFD
  // With tRREFD longer than tRFCpb the bank refreshed last is the only one ready for a REFpb, so
  // pull-ins of idle banks could keep every other bank waiting. Banks that come to the forced level
  // meanwhile must still get their REFpbs within the debt limit at the 1x rate.
  task automatic test_long_rrefd();
    t_rrefd = 97;
    arrive_pct = 0;
    wait_ready();
    clocks(12 * (refi_set >> 1));
    if (max_debt_seen > DEBT_MAX) fail($sformatf("debt reached %0d", max_debt_seen));
    if (n_pull == 0) fail("no pull-in");
  endtask

  // FORCED REFRESH OF A MONOPOLIZED BANK
  // Row hits keep a few banks open, so their refresh is forced with a PRE.
  task automatic test_forced_hit();
    for (int b = 0; b < NB; b++) bank_weight[b] = 0;
    for (int k = 0; k < 3; k++) begin
      int h = (k * 5 + 1) % NB;
      bank_weight[h] = 10;
      hog[h] = 1;
    end
    arrive_pct = 90;
    act_pct = 100;
    serve_pct = 20;
    grant_pct = 5;
    refi_set = 1600;
    wait_ready();
    clocks(20000);
    temp_set = 96;
    clocks(20000);
    if (n_forced_pre == 0) fail("no forced PRE of a monopolized bank");
  endtask

  // ALL-BANK FALLBACK
  // Row-hit streams keep some banks open and the rest idle at -7, so the hogged banks reach the
  // forced level together. Eight hogged banks are paid by PRE and REFpb at every tick, and nine
  // start the fallback, whose REFab takes the idle banks to -8. Every legal unforced refresh is
  // granted, so that the idle banks of 48 keep up and never join the forced ones.
  task automatic test_fallback();
    int refab_before;
    int pre_before;
    arrive_pct = 0;
    grant_pct = 100;
    refi_set = 1600;
    wait_ready();
    clocks(6000);
    wait_mid_interval();
    hog_banks(FALLBACK_BANKS);
    act_pct = 100;
    row_pct = 100;
    refab_before = n_refab;
    pre_before = n_forced_pre;
    clocks(30000);
    if (n_refab != refab_before)
      fail($sformatf("%0d REFab with %0d banks forced at each tick", n_refab - refab_before,
                     FALLBACK_BANKS));
    if (n_forced_pre - pre_before < 10 * FALLBACK_BANKS)
      fail($sformatf("only %0d forced PRE with %0d banks forced at each tick",
                     n_forced_pre - pre_before, FALLBACK_BANKS));

    release_banks();
    act_pct = 50;
    clocks(6000);
    wait_mid_interval();
    hog_banks(FALLBACK_BANKS + 1);
    act_pct = 100;
    refab_before = n_refab;
    clocks(30000);
    if (n_refab - refab_before < 8)
      fail($sformatf("only %0d REFab with %0d banks forced at each tick", n_refab - refab_before,
                     FALLBACK_BANKS + 1));
    release_banks();
    for (int b = 0; b < NB; b++) bank_weight[b] = 1;
    arrive_pct = 30;
    clocks(10000);
  endtask

  // SELF-REFRESH ENTRY AND EXIT
  task automatic test_self_refresh();
    int refab_before;
    arrive_pct = 10;
    wait_ready();
    clocks(3000);

    // software request, and an exit on a queued request
    arrive_pct = 0;
    sr_req_set = 1;
    clocks(3000);
    if (!in_sr) fail("no self-refresh after a software request with idle queues");
    arrive_pct = 100;
    clocks(20);
    arrive_pct = 0;
    clocks(400);
    if (n_srx == 0) fail("no SRX after a queued request");

    // exit by software
    clocks(3000);
    if (!in_sr) fail("no self-refresh re-entry with the request still set");
    sr_req_set = 0;
    clocks(600);
    if (in_sr) fail("still in self-refresh after the request was cleared");

    // idle timeout
    sr_idle_set = 500;
    arrive_pct = 30;
    clocks(2000);
    arrive_pct = 0;
    clocks(4000);
    if (n_sre < 3) fail("no self-refresh after the idle timeout");

    // a queued request during the entry
    arrive_pct = 30;
    clocks(500);
    arrive_pct = 0;
    sr_idle_set = 0;
    sr_req_set = 1;
    temp_set = 99;
    clocks(pick(3, 40));
    arrive_pct = 100;
    clocks(5);
    arrive_pct = 5;
    clocks(2000);
    sr_req_set = 0;
    arrive_pct = 20;
    clocks(3000);

    // Many banks owe refresh and the rest are pulled in to -7. With more than 40 owed the entry
    // pays with a REFab that takes the idle banks to -8 and then pays the rest bank by bank, and
    // with fewer it pays bank by bank only.
    temp_set = 40;
    arrive_pct = 0;
    clocks(3000);
    hog_banks(NB > ENTRY_REFAB_BANKS ? ENTRY_REFAB_BANKS + 1 : NB / 2 + 1);
    act_pct = 100;
    row_pct = 100;
    grant_pct = 5;
    wait_debt(0, 3, 30000);
    wait_mid_interval();
    release_banks();
    refab_before = n_refab;
    sr_req_set = 1;
    clocks(2000);
    if (NB > ENTRY_REFAB_BANKS && min_debt_seen > DEBT_MIN)
      fail("self-refresh entry paid no REFab that took idle banks to -8");
    if (NB <= ENTRY_REFAB_BANKS && n_refab != refab_before)
      fail($sformatf("self-refresh entry paid with REFab at %0d banks", NB));
    if (!in_sr) fail("no self-refresh entry with many banks owed");
    sr_req_set = 0;
    clocks(1000);
  endtask

  // RATE STEPS
  // Eight banks are kept open by row-hit streams, so each of them owes 5 just before a tick, is
  // forced by it and is paid by PRE and REFpb, not by the fallback. The other banks are idle. A
  // step up late in an interval must give one tick, never the ticks the longer interval would owe
  // at the new rate.
  task automatic test_rate_step();
    int from_temp[6] = '{40, 40, 90, 40, 88, 40};
    int to_temp[6] = '{99, 90, 99, 99, 96, 99};
    int late[6] = '{1, 2, 3, 5, 40, 200};
    hog_banks(FALLBACK_BANKS);
    act_pct = 100;
    row_pct = 100;
    grant_pct = 100;
    conflict_pct = 0;
    wait_ready();
    foreach (from_temp[i]) begin
      int ticks_before;
      temp_set = from_temp[i];
      clocks(4000);
      for (int n = 0; n < 20000 && debt[0] != 5; n++) @(negedge clk);
      for (int n = 0; n < 20000 && elapsed != interval() - late[i]; n++) @(negedge clk);
      if (debt[0] != 5) fail($sformatf("step %0d: bank 0 at debt %0d before the step, expected 5", i, debt[0]));
      ticks_before = ticks;
      temp_set = to_temp[i];
      clocks(late[i] + 4);
      if (ticks - ticks_before != 1)
        fail($sformatf("step %0d: %0d ticks in the %0d clocks after the step", i, ticks - ticks_before,
                       late[i] + 4));
      clocks(3000);
    end
    if (max_debt_seen > DEBT_MAX) fail($sformatf("debt reached %0d", max_debt_seen));
    if (n_rate_changes < 6) fail($sformatf("only %0d rate changes", n_rate_changes));
  endtask

  // SELF-REFRESH RACES
  // One request is handshaked at the port at offsets of 0 to 252 clocks after an entry is wanted
  // and reaches the queue up to 30 clocks later, or the other PC's traffic keeps the port busy instead. Every SRE is
  // checked against the port and the queue of the clocks before it.
  function automatic void inject(int b, int delay);
    for (int e = 0; e < 2 * QD; e++) begin
      if (!e_valid[e] && !e_reserved[e]) begin
        arrival_t a;
        a.due = now + 1 + delay;
        a.entry = e;
        a.bank = b;
        a.pend = 4'b0001;
        e_reserved[e] = 1;
        in_flight.push_back(a);
        return;
      end
    end
    fail("no free entry for a request");
  endfunction

  task automatic test_sr_race();
    int met = 0;
    int before_sre = 0;
    int cancelled = 0;
    int other = 0;
    arrive_pct = 0;
    port_tail_max = 20;
    wait_ready();
    clocks(3000);
    for (int round = 0; round < 64; round++) begin
      longint handshake;
      longint wish;
      longint first_sre;
      if (round % 2 == 0) begin
        sr_req_set = 1;
        sr_idle_set = 0;
      end else begin
        sr_req_set = 0;
        sr_idle_set = 100;
      end
      for (int n = 0; n < 20000 && !latch; n++) @(negedge clk);
      if (!latch) fail($sformatf("round %0d: self-refresh never wanted", round));
      wish = now;
      if (round % 4 < 2) begin
        // the request is handshaked in the clock the SRE is requested, which the SRE may still
        // pass when it goes out in the next clock and must not when it is held one clock more
        snipe_hold = round % 4;
        snipe_armed = 1;
        for (int n = 0; n < 2000 && snipe_armed; n++) @(negedge clk);
        if (snipe_armed) fail($sformatf("round %0d: no SRE requested", round));
        snipe_armed = 0;
        handshake = snipe_time;
      end else begin
        clocks(round * 4);
        handshake = now + 1;
        if (round % 8 == 7) begin
          other_left = pick(5, 60);
          other++;
        end else begin
          inject(pick(0, NB - 1), pick(0, 30));
        end
      end
      clocks(600);
      first_sre = -1;
      foreach (sre_log[i]) begin
        if (sre_log[i] >= wish) begin
          first_sre = sre_log[i];
          break;
        end
      end
      if (first_sre >= 0 && first_sre < handshake) before_sre++;
      else if (first_sre >= 0 && first_sre <= handshake + 1) met++;
      else cancelled++;
      if (round % 4 == 0 && first_sre != handshake + 1)
        fail($sformatf("round %0d: the SRE did not go out in the clock after the handshake", round));
      if (round % 4 == 1 && first_sre >= 0 && first_sre <= handshake + 2)
        fail($sformatf("round %0d: the SRE went out two clocks after a handshake", round));
      sre_log.delete();
      sr_req_set = 0;
      sr_idle_set = 0;
      for (int n = 0; n < 2000 && (in_sr || port_busy); n++) @(negedge clk);
      clocks(pick(0, 50));
    end
    $display("INFO sr_race: %0d requests met an SRE, %0d cancelled an entry, %0d arrived in self-refresh, %0d rounds of other traffic",
             met, cancelled, before_sre, other);
    if (met == 0) fail("no request was handshaked in the clocks an SRE may still pass");
    if (cancelled == 0) fail("no request cancelled an entry");
  endtask

  // REFPB PRIORITY
  // Every bank has a queued request and stays closed, except the last bank, which a row-hit
  // stream keeps open until it owes two more than the others. It is closed just before a tick,
  // so after the tick it owes three and the others one, and it must be refreshed first once it
  // can take a REFpb.
  task automatic test_priority();
    int last = NB - 1;
    int rounds = 0;
    hog_banks(NB);
    for (int b = 0; b < NB; b++) act_allowed[b] = 0;
    act_pct = 100;
    row_pct = 100;
    grant_pct = 100;
    wait_ready();
    clocks(3000);
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 20000 && debt[last] > debt[0]; n++) @(negedge clk);
      wait_mid_interval();
      act_allowed[last] = 1;
      conflict_pct = 0;
      for (int n = 0; n < 20000 && debt[last] < debt[0] + 2; n++) @(negedge clk);
      wait_mid_interval();
      if (debt[last] != debt[0] + 2) continue;
      for (int n = 0; n < 20000 && elapsed != interval() - 4; n++) @(negedge clk);
      act_allowed[last] = 0;
      hog[last] = 0;
      conflict_pct = 100;
      clocks(3);
      if (!b_open[last]) rounds++;
      clocks(500);
      hog[last] = 1;
    end
    if (rounds < 2) fail($sformatf("the bank was ahead by two at a tick in %0d rounds", rounds));
  endtask

  // IDLE BANKS FIRST
  // Every bank has a queued request and stays closed. Unforced grants stop before a tick, so every
  // bank owes one after it, and then the last bank loses its request. It must get the REFpb ahead
  // of the busy banks of lower index. In the second part the last bank is held open by a row-hit
  // stream until a tick forces it, while bank 0 is made idle and owed, and the forced PRE and REFpb
  // of the last bank must be requested first.
  function automatic void set_bank_busy(int b, bit busy);
    e_valid[b] = busy;
    e_bank[b] = b;
    e_pend[b] = 4'b0011;
    e_sticky[b] = busy;
  endfunction

  task automatic wait_tick();
    int ticks_before = ticks;
    for (int n = 0; n < 20000 && ticks == ticks_before; n++) @(negedge clk);
    if (ticks == ticks_before) fail("no tick");
  endtask

  task automatic test_busy_pref();
    int idle_bank = NB - 1;
    int forced_bank = NB - 1;
    int first_refpb;
    int refpb_before;
    bit seen_other;
    hog_banks(NB);
    for (int b = 0; b < NB; b++) act_allowed[b] = 0;
    act_pct = 100;
    row_pct = 100;
    grant_pct = 100;
    conflict_pct = 0;
    refi_set = 1600;
    wait_ready();
    clocks(3000);

    // two owed banks at the same debt, one of them busy
    for (int n = 0; n < 20000 && max_debt_over_banks() > 0; n++) @(negedge clk);
    wait_mid_interval();
    grant_pct = 0;
    wait_tick();
    for (int b = 0; b < NB; b++) begin
      if (debt[b] != 1) fail($sformatf("bank %0d at debt %0d after the tick, expected 1", b, debt[b]));
    end
    set_bank_busy(idle_bank, 0);
    clocks(10);
    if (!ref_req_valid || ref_req_cmd != RSD_CMD_REFPB || int'(ref_req_bank) != idle_bank)
      fail($sformatf("request %0d %s bank %0d with bank %0d idle and owed, expected REFpb of it",
                     ref_req_valid, cmd_name(int'(ref_req_cmd)), ref_req_bank, idle_bank));
    refpb_before = n_refpb;
    first_refpb = -1;
    grant_pct = 100;
    for (int n = 0; n < 200 && first_refpb < 0; n++) begin
      @(negedge clk);
      if (n_refpb != refpb_before) first_refpb = last_refpb_bank;
    end
    if (first_refpb != idle_bank)
      fail($sformatf("first REFpb went to bank %0d, expected idle bank %0d", first_refpb, idle_bank));
    clocks(500);

    // a forced busy bank ahead of an idle owed one of lower index
    set_bank_busy(forced_bank, 1);
    for (int n = 0; n < 20000 && debt[forced_bank] < 0; n++) @(negedge clk);
    act_allowed[forced_bank] = 1;
    for (int n = 0; n < 20000 && !(b_open[forced_bank] && debt[forced_bank] == 5); n++) @(negedge clk);
    if (!b_open[forced_bank] || debt[forced_bank] != 5)
      fail($sformatf("bank %0d open %0d at debt %0d, expected open at 5", forced_bank,
                     b_open[forced_bank], debt[forced_bank]));
    act_allowed[forced_bank] = 0;
    wait_mid_interval();
    grant_pct = 0;
    wait_tick();
    set_bank_busy(0, 0);
    if (debt[forced_bank] != DEBT_FORCED || debt[0] < 1)
      fail($sformatf("bank %0d at %0d and bank 0 at %0d after the tick", forced_bank,
                     debt[forced_bank], debt[0]));
    seen_other = 0;
    refpb_before = n_refpb;
    for (int n = 0; n < 100 && n_refpb == refpb_before; n++) begin
      @(negedge clk);
      if (ref_req_valid && int'(ref_req_bank) != forced_bank && b_open[forced_bank]) seen_other = 1;
    end
    if (seen_other) fail($sformatf("a request for another bank while forced bank %0d was open", forced_bank));
    if (n_refpb == refpb_before || last_refpb_bank != forced_bank)
      fail($sformatf("forced bank %0d got no REFpb with bank 0 idle and owed", forced_bank));
    grant_pct = 100;
    release_banks();
    clocks(2000);
  endtask

  function automatic int max_debt_over_banks();
    int m = -100;
    for (int b = 0; b < NB; b++) if (debt[b] > m) m = debt[b];
    return m;
  endfunction

  // DEBT LIMIT
  // The bench withholds refresh far longer than rsd_init ever does, so the debt passes +8 and
  // the error must rise with it.
  task automatic test_debt_limit();
    expect_debt_err = 1;
    refi_set = 1600;
    temp_set = 99;
    wait_ready();
    clocks(5);
    init_state = INIT_OWN;
    init_left = 5 * (1600 >> 3) + 100;
    clocks(init_left + 50);
    if (model_err_time < 0) fail("the debt never passed +8");
    else if (debt_err_rise < 0) fail("ref_debt_err never rose");
    else if (debt_err_rise - model_err_time > 3 || debt_err_rise < model_err_time)
      fail($sformatf("ref_debt_err rose at %0d for a debt out of range at %0d", debt_err_rise,
                     model_err_time));
  endtask

  // TICKS AFTER SELF-REFRESH
  // An idle PC is pulled in to -7 and enters self-refresh. The request is cleared so that the SRX
  // comes 60 to 200 clocks before the interval that ran at the entry would have ended. The model
  // restarts every debt at zero and the interval at the SRX, so a tick on the old schedule shows
  // as a pull-in below -7 or a request the model does not expect.
  task automatic test_srx_restart();
    arrive_pct = 0;
    grant_pct = 100;
    wait_ready();
    for (int round = 0; round < 6; round++) begin
      int early = pick(60, 200);
      int ticks_before;
      longint srx_before;
      temp_set = round < 3 ? 40 : 90;
      clocks(4000);
      sr_req_set = 1;
      for (int n = 0; n < 20000 && !in_sr; n++) @(negedge clk);
      if (!in_sr) fail($sformatf("round %0d: no self-refresh entry", round));
      clocks(pick(10, 200));
      for (int n = 0; n < 20000 && interval() - elapsed != early + 2; n++) @(negedge clk);
      srx_before = srx_time;
      sr_req_set = 0;
      for (int n = 0; n < 100 && srx_time == srx_before; n++) @(negedge clk);
      if (srx_time == srx_before) begin
        fail($sformatf("round %0d: no SRX", round));
        continue;
      end
      if (interval() - elapsed < 50)
        fail($sformatf("round %0d: SRX only %0d clocks before the old interval end", round,
                       interval() - elapsed));
      ticks_before = ticks;
      for (int n = 0; n < 100000 && ticks < ticks_before + 2; n++) @(negedge clk);
    end
    if (n_srx < 6) fail($sformatf("only %0d SRX", n_srx));
  endtask

  // REFRESH THAT CANNOT KEEP UP
  // An idle PC with a tREFI of 100 to 180 slots owes more than refresh can pay, so the debts climb
  // to the ceiling of +15 and stay out of range, and ref_debt_err stays set. With a tREFI of 34
  // slots and traffic, forced refresh yields after each REFab or forced REFpb, and every queued
  // request is still served.
  task automatic test_overrun();
    int refab_before;
    int refpb_before;
    expect_debt_err = 1;
    arrive_pct = 0;
    grant_pct = 100;
    refi_set = pick(100, 180);
    wait_ready();
    clocks(6000);
    if (max_debt_seen != DEBT_CEILING) fail($sformatf("debt reached %0d, expected the ceiling %0d",
                                                      max_debt_seen, DEBT_CEILING));
    refpb_before = n_refpb;
    refab_before = n_refab;
    clocks(8000);
    if (n_refpb - refpb_before + n_refab - refab_before < 40)
      fail($sformatf("only %0d REFpb and %0d REFab in 8,000 clocks of overrun", n_refpb - refpb_before,
                     n_refab - refab_before));

    refi_set = 34;
    arrive_pct = 30;
    act_pct = 80;
    serve_pct = 40;
    row_pct = 80;
    grant_pct = 50;
    max_entry_wait = 0;
    refab_before = n_refab;
    clocks(30000);
    if (n_refab == refab_before) fail("no REFab with tREFI 34 slots");
    if (max_entry_wait == 0) fail("no request served with tREFI 34 slots");
    if (max_entry_wait > 8 * YIELD_CLOCKS)
      fail($sformatf("a request waited %0d clocks with tREFI 34 slots", max_entry_wait));
    for (int e = 0; e < 2 * QD; e++) begin
      if (e_valid[e] && !e_sticky[e] && now - e_since[e] > 8 * YIELD_CLOCKS)
        fail($sformatf("entry %0d of bank %0d waiting for %0d clocks", e, e_bank[e], now - e_since[e]));
    end
    if (!ref_debt_err) fail("ref_debt_err low in overrun");
    $display("INFO overrun: longest wait %0d clocks", max_entry_wait);
  endtask

  // LOW THRESHOLDS
  // A TEMP threshold below the hysteresis gives a fall-back level of zero, so the rate steps down
  // only to the next rate up and stays there.
  task automatic test_temp_low();
    int two_x[4] = '{7, 0, 1, 1};
    int four_x[4] = '{64, 3, 64, 5};
    int hyst[4] = '{14, 2, 2, 9};
    int temps[7] = '{19, 70, 55, 45, 0, 19, 2};
    arrive_pct = 10;
    wait_ready();
    foreach (two_x[i]) begin
      temp_2x_set = two_x[i];
      temp_4x_set = four_x[i];
      hyst_set = hyst[i];
      foreach (temps[k]) begin
        temp_set = temps[k];
        clocks(pick(20, 600));
      end
    end
    temp_2x_set = 85;
    temp_4x_set = 95;
    hyst_set = 2;
    temp_set = 40;
    clocks(2000);
    if (n_rate_changes < 10) fail($sformatf("only %0d rate changes", n_rate_changes));
  endtask

  // RANDOM
  task automatic test_random(int length);
    bit hot_phase = 0;
    other_pct = 2;
    temp_set = 70;
    update_pct = 2;
    refi_set = pick(2000 + 8 * NB, REFI_SLOTS + 200);
    wait_ready();
    for (int n = 0; n < length; n += 500) begin
      // the sensor moves a few degrees at a time, and more in a hot phase
      temp_set = temp_set + pick(0, 6) - 3 + (hot_phase ? 2 : -2);
      if (chance(3)) hot_phase = !hot_phase;
      if (temp_set < 50) temp_set = 50;
      if (temp_set > 110) temp_set = 110;
      if (chance(10)) begin
        arrive_pct = chance(40) ? 0 : pick(1, 60);
        for (int b = 0; b < NB; b++) begin
          bank_weight[b] = chance(70) ? pick(0, 4) : 0;
          hog[b] = chance(5);
        end
        act_pct = pick(10, 100);
        serve_pct = pick(5, 80);
        grant_pct = pick(5, 100);
        row_pct = pick(0, 100);
        conflict_pct = pick(0, 10);
        port_delay_max = pick(0, 30);
        port_tail_max = pick(0, 40);
        other_pct = chance(50) ? 0 : pick(1, 10);
      end
      if (chance(8)) sr_req_set = !sr_req_set;
      if (chance(8)) sr_idle_set = chance(50) ? 0 : pick(50, 2000);
      if (chance(2)) begin
        do_reset(pick(1, 5));
        wait_ready();
      end
      clocks(500);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h0101_0101);
    defaults();
    cfg_t_xs = RSD_TIMER_W'(XS_SLOTS);
    debt_err_rise = -1;
    model_err_time = -1;
    min_debt_seen = 100;
    max_debt_seen = -100;
    do_reset(3);
    case (test_name)
      "ticks": test_ticks();
      "pull_in": test_pull_in();
      "forced_hit": test_forced_hit();
      "fallback": test_fallback();
      "self_refresh": test_self_refresh();
      "debt_limit": test_debt_limit();
      "priority": test_priority();
      "busy_pref": test_busy_pref();
      "rate_step": test_rate_step();
      "sr_race": test_sr_race();
      "srx_restart": test_srx_restart();
      "overrun": test_overrun();
      "temp_low": test_temp_low();
      "long_rrefd": test_long_rrefd();
      "random": test_random(120000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (n_refpb == 0 && test_name != "debt_limit") fail("no REFpb went out");
    if (priority_checks == 0 && test_name != "debt_limit") fail("no request had its order checked");
    $display("INFO %s: %0d ticks (%0d 1x, %0d 2x, %0d 4x), %0d rate changes, %0d REFpb (%0d pulled in, %0d forced), %0d forced PRE, %0d PREA, %0d REFab, %0d SRE, %0d SRX, %0d updates, debt %0d..%0d",
             test_name, ticks, ticks_at[0], ticks_at[1], ticks_at[2], n_rate_changes, n_refpb,
             n_pull, n_forced_refpb, n_forced_pre, n_prea, n_refab, n_sre, n_srx, n_updates,
             min_debt_seen, max_debt_seen);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
