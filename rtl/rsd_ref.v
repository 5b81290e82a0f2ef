// Per-PC refresh debt, temperature rate, all-bank fallback and self-refresh.
module rsd_ref #(
    parameter integer NUM_BANKS   = 48,
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    init_ref_enable,
    init_ref_forced,
    temperature,
    cfg_t_refi,
    cfg_temp_2x,
    cfg_temp_4x,
    cfg_temp_hyst,
    cfg_sr_idle,
    cfg_sr_req,
    cfg_t_xs,
    rq_rd_pend,
    rq_rd_bank,
    rq_wr_pend,
    rq_wr_bank,
    axi_outstanding,
    bk_open,
    bk_refpb_ok,
    bk_in_sr,
    sc_ref_ack,
    sc_ref_cmd,
    sc_ref_bank,
    ref_req_valid,
    ref_req_cmd,
    ref_req_bank,
    ref_req_forced,
    ref_hold,
    ref_forced_any,
    ref_rate,
    ref_in_sr,
    ref_sr_busy,
    ref_debt_err
);

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer BANK_IDX_W = $clog2(NUM_BANKS);
  localparam integer IDLE_W = 16;
  // Below 16 banks, as in the formal runs, the limit is half the banks.
  localparam integer HALF_BANKS_INT = NUM_BANKS / 2;
  localparam integer FALLBACK_INT = RSD_FALLBACK_BANKS < HALF_BANKS_INT ? RSD_FALLBACK_BANKS : HALF_BANKS_INT;
  localparam [BANK_IDX_W:0] FALLBACK_BANKS = FALLBACK_INT[BANK_IDX_W:0];

  // Debt levels of the refresh policy
  localparam signed [RSD_DEBT_W-1:0] DEBT_FORCED = 5'sd6;
  localparam signed [RSD_DEBT_W-1:0] DEBT_OWED = 5'sd1;
  localparam signed [RSD_DEBT_W-1:0] DEBT_PULL_MIN = -5'sd6;  // a pull-in leaves at least -7
  localparam signed [RSD_DEBT_W-1:0] DEBT_MIN = -5'sd8;
  localparam signed [RSD_DEBT_W-1:0] DEBT_MAX = 5'sd8;
  localparam signed [RSD_DEBT_W-1:0] DEBT_CEILING = 5'sd15;

  // Forced refresh yields this long after each forced refresh while a debt is out of range
  localparam integer YIELD_W = 11;
  localparam [YIELD_W-1:0] YIELD_CLOCKS = 11'd1024;

  // Debt as an unsigned level, -8 at 0 and +8 at 16
  localparam integer LEVEL_W = 5;
  localparam integer LEVEL_SPACE = 32;
  localparam [LEVEL_W-1:0] LEVEL_TOP = 5'd16;
  localparam [LEVEL_W-1:0] LEVEL_ZERO = 5'd8;
  localparam [LEVEL_W-1:0] LEVEL_FORCED = 5'd14;

  // Pick key, the level lifted above every busy owed level for a forced bank or an idle owed one
  localparam integer NUM_KEYS = 22;
  localparam [LEVEL_W-1:0] KEY_LIFT = 5'd5;
  localparam [LEVEL_W-1:0] KEY_FORCED = LEVEL_FORCED + KEY_LIFT;

  // Pick tree over the banks, padded to a power of two
  localparam integer TREE_LEAVES = 1 << BANK_IDX_W;

  // An entry pays with REFab once it beats a REFpb per owed bank, which needs more banks than
  // NUM_BANKS below 41, so the limit is clipped to fit the count.
  localparam integer ENTRY_REFAB_RATIO = RSD_TRFCAB_SL / RSD_TRREFD_SL;
  localparam integer ENTRY_REFAB_INT =
      ENTRY_REFAB_RATIO < NUM_BANKS ? ENTRY_REFAB_RATIO : NUM_BANKS;
  localparam [BANK_IDX_W:0] ENTRY_REFAB_BANKS = ENTRY_REFAB_INT[BANK_IDX_W:0];

  // Tick rates
  localparam [1:0] RATE_1X = 2'd0;
  localparam [1:0] RATE_2X = 2'd1;
  localparam [1:0] RATE_4X = 2'd2;

  // Self-refresh states
  localparam integer SR_STATE_W = 3;
  localparam [SR_STATE_W-1:0] SR_RUN = 3'd0;
  localparam [SR_STATE_W-1:0] SR_PAY = 3'd1;
  localparam [SR_STATE_W-1:0] SR_CLOSE = 3'd2;
  localparam [SR_STATE_W-1:0] SR_ENTER = 3'd3;
  localparam [SR_STATE_W-1:0] SR_IN = 3'd4;
  localparam [SR_STATE_W-1:0] SR_EXIT = 3'd5;

  input wire clk;
  input wire rst_n;

  input wire init_ref_enable;  // requests go out only while set, and ticks run from its first rise
  input wire init_ref_forced;  // only refresh at the forced level may go out

  // RATE AND SELF-REFRESH SETTINGS
  input wire [7:0] temperature;
  input wire [RSD_REFI_W-1:0] cfg_t_refi;  // slots at the 1x rate
  input wire [7:0] cfg_temp_2x;
  input wire [7:0] cfg_temp_4x;
  input wire [3:0] cfg_temp_hyst;
  input wire [IDLE_W-1:0] cfg_sr_idle;  // idle clocks before self-refresh, 0 disables
  input wire cfg_sr_req;
  input wire [RSD_TIMER_W-1:0] cfg_t_xs;  // slots

  // QUEUE ACTIVITY
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  input wire axi_outstanding;  // an AXI request of either PC is not complete at the port

  // BANK STATE
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS-1:0] bk_refpb_ok;
  input wire bk_in_sr;

  // SCHEDULER HANDSHAKE
  input wire sc_ref_ack;  // the request is on the port this clock
  input wire [RSD_ROW_CMD_W-1:0] sc_ref_cmd;
  input wire [RSD_BANK_W-1:0] sc_ref_bank;
  output wire ref_req_valid;
  output wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;
  output wire [RSD_BANK_W-1:0] ref_req_bank;
  output wire ref_req_forced;
  output wire [NUM_BANKS-1:0] ref_hold;  // banks that must not be opened

  // STATUS
  output wire ref_forced_any;
  output wire [1:0] ref_rate;
  output wire ref_in_sr;
  output wire ref_sr_busy;  // from the clock after SRE to the end of tXS after SRX
  output wire ref_debt_err;

  integer bank;
  integer entry;
  integer key;

  // TEMPERATURE RATE
  reg [1:0] rate_q;
  reg [1:0] rate_next;
  wire [7:0] hyst = {4'd0, cfg_temp_hyst};
  wire [7:0] temp_2x_low = cfg_temp_2x > hyst ? cfg_temp_2x - hyst : 8'd0;
  wire [7:0] temp_4x_low = cfg_temp_4x > hyst ? cfg_temp_4x - hyst : 8'd0;
  wire temp_at_2x = temperature >= cfg_temp_2x;
  wire temp_at_4x = temperature >= cfg_temp_4x;
  wire temp_below_2x = temperature < temp_2x_low;
  wire temp_below_4x = temperature < temp_4x_low;

  always @(*) begin
    rate_next = rate_q;
    case (rate_q)
      RATE_1X: begin
        if (temp_at_4x) rate_next = RATE_4X;
        else if (temp_at_2x) rate_next = RATE_2X;
      end
      RATE_2X: begin
        if (temp_at_4x) rate_next = RATE_4X;
        else if (temp_below_2x) rate_next = RATE_1X;
      end
      default: begin
        if (temp_below_2x) rate_next = RATE_1X;
        else if (temp_below_4x) rate_next = RATE_2X;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= RATE_1X;
    end else begin
      rate_q <= rate_next;
    end
  end

  // PORT COMMANDS
  wire ack_refpb = sc_ref_ack && sc_ref_cmd == RSD_CMD_REFPB;
  wire ack_refab = sc_ref_ack && sc_ref_cmd == RSD_CMD_REFAB;
  wire ack_sre = sc_ref_ack && sc_ref_cmd == RSD_CMD_SRE;
  wire ack_srx = sc_ref_ack && sc_ref_cmd == RSD_CMD_SRX;

  // TICK
  // An interval restarts from zero at every tick. A rate that rises below the clocks already run
  // ends the interval with one tick, and the ticks it would have owed are never charged back, so
  // ticks stay at least one 4x interval apart and a rate step cannot push a debt past +8.
  // The last clock count of an interval is kept for each rate, and the one of rate_q is
  // registered with it, which keeps the shift and the subtract off the sensor and debt paths.
  // The SRX restarts the interval like a tick, so no tick of the schedule before the entry is
  // charged after the exit.
  reg started_q;
  reg [RSD_REFI_W-1:0] elapsed_q;
  reg [RSD_REFI_W-1:0] last_1x_q;
  reg [RSD_REFI_W-1:0] last_2x_q;
  reg [RSD_REFI_W-1:0] last_4x_q;
  reg [RSD_REFI_W-1:0] period_last_q;  // last clock count of the interval at rate_q
  reg [SR_STATE_W-1:0] sr_state_q;
  wire [RSD_REFI_W-1:0] period_1x = cfg_t_refi >> 1;
  wire [RSD_REFI_W-1:0] period_2x = cfg_t_refi >> 2;
  wire [RSD_REFI_W-1:0] period_4x = cfg_t_refi >> 3;
  wire tick = started_q && elapsed_q >= period_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      elapsed_q <= {RSD_REFI_W{1'b0}};
      period_last_q <= {RSD_REFI_W{1'b0}};
      last_1x_q <= {RSD_REFI_W{1'b0}};
      last_2x_q <= {RSD_REFI_W{1'b0}};
      last_4x_q <= {RSD_REFI_W{1'b0}};
    end else begin
      if (init_ref_enable) started_q <= 1'b1;
      if (!started_q || tick || ack_srx) elapsed_q <= {RSD_REFI_W{1'b0}};
      else elapsed_q <= elapsed_q + 1'b1;
      last_1x_q <= (period_1x == {RSD_REFI_W{1'b0}}) ? period_1x : period_1x - 1'b1;
      last_2x_q <= (period_2x == {RSD_REFI_W{1'b0}}) ? period_2x : period_2x - 1'b1;
      last_4x_q <= (period_4x == {RSD_REFI_W{1'b0}}) ? period_4x : period_4x - 1'b1;
      case (rate_next)
        RATE_1X: period_last_q <= last_1x_q;
        RATE_2X: period_last_q <= last_2x_q;
        default: period_last_q <= last_4x_q;
      endcase
    end
  end

  // BANK ACTIVITY
  reg [NUM_BANKS-1:0] busy_q;
  reg [NUM_BANKS-1:0] busy_next;

  always @(*) begin
    busy_next = {NUM_BANKS{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (|rq_rd_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &&
            rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W] == bank[RSD_BANK_W-1:0]) begin
          busy_next[bank] = 1'b1;
        end
        if (|rq_wr_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &&
            rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W] == bank[RSD_BANK_W-1:0]) begin
          busy_next[bank] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NUM_BANKS{1'b0}};
    end else begin
      busy_q <= busy_next;
    end
  end

  wire any_busy = |busy_q;
  wire pc_idle = !any_busy && !axi_outstanding;

  // DEBT
  reg signed [RSD_DEBT_W-1:0] debt_q[0:NUM_BANKS-1];
  wire tick_counts = tick && !ack_sre && sr_state_q != SR_IN && sr_state_q != SR_EXIT;
  reg debt_err_q;
  reg debt_err_next;
  reg [NUM_BANKS-1:0] refreshed;
  reg [NUM_BANKS-1:0] tick_adds;

  // Ceiling
  // A tick that would lift a bank above +15 is dropped, so the count never wraps and a bank that
  // refresh cannot keep up with stays owed.
  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      refreshed[bank] = ack_refab || (ack_refpb && sc_ref_bank == bank[RSD_BANK_W-1:0]);
      tick_adds[bank] = tick_counts && (debt_q[bank] != DEBT_CEILING || refreshed[bank]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        debt_q[bank] <= DEBT_FORCED;
      end
    end else if (ack_srx) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        debt_q[bank] <= {RSD_DEBT_W{1'b0}};
      end
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        debt_q[bank] <= debt_q[bank]
            + {{(RSD_DEBT_W-1){1'b0}}, tick_adds[bank]}
            - {{(RSD_DEBT_W-1){1'b0}}, ack_refab}
            - {{(RSD_DEBT_W-1){1'b0}},
               ack_refpb && sc_ref_bank == bank[RSD_BANK_W-1:0]};
      end
    end
  end

  always @(*) begin
    debt_err_next = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (debt_q[bank] > DEBT_MAX || debt_q[bank] < DEBT_MIN) debt_err_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_err_q <= 1'b0;
    end else begin
      debt_err_q <= debt_err_next;
    end
  end

  // DEBT CLASSES
  reg [NUM_BANKS-1:0] forced_q;
  reg [NUM_BANKS-1:0] owed_q;
  reg [NUM_BANKS-1:0] floor_q;  // at -8, so a REFab must wait
  reg many_forced_q;  // more banks forced than the fallback limit
  reg entry_refab_q;  // enough banks owe for an entry to pay with REFab
  reg [BANK_IDX_W:0] forced_count;
  reg [BANK_IDX_W:0] owed_count;

  always @(*) begin
    forced_count = {(BANK_IDX_W + 1) {1'b0}};
    owed_count   = {(BANK_IDX_W + 1) {1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      forced_count = forced_count + {{BANK_IDX_W{1'b0}}, forced_q[bank]};
      owed_count   = owed_count + {{BANK_IDX_W{1'b0}}, owed_q[bank]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_q <= {NUM_BANKS{1'b0}};
      owed_q <= {NUM_BANKS{1'b0}};
      floor_q <= {NUM_BANKS{1'b0}};
      many_forced_q <= 1'b0;
      entry_refab_q <= 1'b0;
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        forced_q[bank] <= debt_q[bank] >= DEBT_FORCED;
        owed_q[bank]   <= debt_q[bank] >= DEBT_OWED;
        floor_q[bank]  <= debt_q[bank] <= DEBT_MIN;
      end
      many_forced_q <= forced_count > FALLBACK_BANKS;
      entry_refab_q <= owed_count > ENTRY_REFAB_BANKS;
    end
  end

  // YIELD
  // While a debt is out of range, refresh cannot keep up with the ticks and forced refresh would
  // hold the banks for good. A REFpb of a forced bank or a REFab outside a yield then starts one, in
  // which nothing is forced or held, so queued requests still get their row commands and columns.
  reg [YIELD_W-1:0] yield_left_q;
  reg ack_forced_bank;
  wire yielding = yield_left_q != {YIELD_W{1'b0}};

  always @(*) begin
    ack_forced_bank = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (sc_ref_bank == bank[RSD_BANK_W-1:0] && forced_q[bank]) ack_forced_bank = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_left_q <= {YIELD_W{1'b0}};
    end else if (debt_err_q && !yielding && (ack_refab || (ack_refpb && ack_forced_bank))) begin
      yield_left_q <= YIELD_CLOCKS;
    end else if (yielding) begin
      yield_left_q <= yield_left_q - 1'b1;
    end
  end

  wire [NUM_BANKS-1:0] forced_live = yielding ? {NUM_BANKS{1'b0}} : forced_q;
  wire any_owed = |owed_q;
  wire all_bank_mode = many_forced_q && !(|floor_q) && !yielding;
  wire all_bank_pay = entry_refab_q && !(|floor_q);

  // Forced bank waiting for its REFpb
  // While a forced bank is closed but may not take its REFpb yet, only forced requests go out. Every
  // REFpb of another bank restarts tRREFD for it, and with tRREFD longer than tRFCpb the bank refreshed
  // last stays the only ready one, so pull-ins of that bank would keep the forced bank waiting past
  // its limit. The flag is staged with the pick, so a stale unforced pick is dropped as well.
  reg forced_wait_s1;
  reg forced_wait_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_wait_s1 <= 1'b0;
      forced_wait_s2 <= 1'b0;
    end else begin
      forced_wait_s1 <= |(forced_live & ~bk_open & ~bk_refpb_ok);
      forced_wait_s2 <= forced_wait_s1;
    end
  end

  // PICK STAGE 1
  // Registers every bank's pick key and whether it is a candidate, with one bit per key that has a
  // candidate. A 48-way maximum of keys does not fit one clock, so the top key and the lowest bank
  // at it are found in two more stages.
  // Below the forced level an owed bank with no queued request is lifted above every busy one, so a
  // streamed bank is not stalled for tRFCpb while an idle bank owes refresh.
  reg [LEVEL_W-1:0] level_now[0:NUM_BANKS-1];
  reg [LEVEL_W-1:0] key_now[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] cand_now;
  reg [NUM_KEYS-1:0] key_any_now;
  reg [LEVEL_W-1:0] key_s1[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] cand_s1;
  reg [NUM_BANKS-1:0] open_s1;
  reg [NUM_KEYS-1:0] key_any_s1;
  wire pull_allowed = sr_state_q == SR_RUN && !all_bank_mode;

  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (debt_q[bank] > DEBT_MAX) level_now[bank] = LEVEL_TOP;
      else if (debt_q[bank] < DEBT_MIN) level_now[bank] = {LEVEL_W{1'b0}};
      else level_now[bank] = debt_q[bank] - DEBT_MIN;

      if (debt_q[bank] >= DEBT_FORCED || (debt_q[bank] >= DEBT_OWED && !busy_q[bank])) begin
        key_now[bank] = level_now[bank] + KEY_LIFT;
      end else begin
        key_now[bank] = level_now[bank];
      end

      cand_now[bank] = 1'b0;
      if (sr_state_q == SR_RUN) begin
        cand_now[bank] = (debt_q[bank] >= DEBT_FORCED && bk_open[bank] && !yielding) ||
            (debt_q[bank] >= DEBT_OWED && !bk_open[bank] && bk_refpb_ok[bank]) ||
            (pull_allowed && debt_q[bank] >= DEBT_PULL_MIN && !busy_q[bank] &&
             !bk_open[bank] && bk_refpb_ok[bank]);
      end else if (sr_state_q == SR_PAY) begin
        cand_now[bank] = debt_q[bank] >= DEBT_OWED && (bk_open[bank] || bk_refpb_ok[bank]);
      end
    end
    for (key = 0; key < NUM_KEYS; key = key + 1) begin
      key_any_now[key] = 1'b0;
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (cand_now[bank] && key_now[bank] == key[LEVEL_W-1:0]) key_any_now[key] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        key_s1[bank] <= {LEVEL_W{1'b0}};
      end
      cand_s1 <= {NUM_BANKS{1'b0}};
      open_s1 <= {NUM_BANKS{1'b0}};
      key_any_s1 <= {NUM_KEYS{1'b0}};
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        key_s1[bank] <= key_now[bank];
      end
      cand_s1 <= cand_now;
      open_s1 <= bk_open;
      key_any_s1 <= key_any_now;
    end
  end

  // PICK STAGE 2
  // Finds the highest key with a candidate and registers the candidates at that key.
  wire [LEVEL_SPACE-1:0] key_leaf = {{(LEVEL_SPACE - NUM_KEYS) {1'b0}}, key_any_s1};
  wire key_node_valid[1:2*LEVEL_SPACE-1];
  wire [LEVEL_W-1:0] key_node_index[1:2*LEVEL_SPACE-1];
  wire [LEVEL_W-1:0] top_key = key_node_index[1];
  wire [NUM_BANKS-1:0] match;
  reg [NUM_BANKS-1:0] match_s2;
  reg [NUM_BANKS-1:0] open_s2;
  reg [LEVEL_W-1:0] top_key_s2;

  genvar node;
  generate
    for (node = LEVEL_SPACE; node < 2 * LEVEL_SPACE; node = node + 1) begin : g_key_leaf
      localparam integer LEAF_KEY = node - LEVEL_SPACE;
      assign key_node_valid[node] = key_leaf[LEAF_KEY];
      assign key_node_index[node] = LEAF_KEY[LEVEL_W-1:0];
    end
    for (node = 1; node < LEVEL_SPACE; node = node + 1) begin : g_key_node
      assign key_node_valid[node] = key_node_valid[2*node] || key_node_valid[2*node+1];
      assign key_node_index[node] =
          key_node_valid[2*node+1] ? key_node_index[2*node+1] : key_node_index[2*node];
    end

    for (node = 0; node < NUM_BANKS; node = node + 1) begin : g_match
      assign match[node] = cand_s1[node] && key_s1[node] == top_key;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s2 <= {NUM_BANKS{1'b0}};
      open_s2 <= {NUM_BANKS{1'b0}};
      top_key_s2 <= {LEVEL_W{1'b0}};
    end else begin
      match_s2 <= match;
      open_s2 <= open_s1;
      top_key_s2 <= top_key;
    end
  end

  // PICK STAGE 3
  // The lowest bank index among the registered candidates, as a binary tree.
  wire [TREE_LEAVES-1:0] bank_leaf = {{(TREE_LEAVES - NUM_BANKS) {1'b0}}, match_s2};
  wire [TREE_LEAVES-1:0] open_leaf = {{(TREE_LEAVES - NUM_BANKS) {1'b0}}, open_s2};
  wire bank_node_valid[1:2*TREE_LEAVES-1];
  wire [BANK_IDX_W-1:0] bank_node_index[1:2*TREE_LEAVES-1];
  wire bank_node_open[1:2*TREE_LEAVES-1];
  wire pick_found = bank_node_valid[1];
  wire [RSD_BANK_W-1:0] pick_bank = {{(RSD_BANK_W - BANK_IDX_W) {1'b0}}, bank_node_index[1]};
  wire pick_open = bank_node_open[1];

  generate
    for (node = TREE_LEAVES; node < 2 * TREE_LEAVES; node = node + 1) begin : g_bank_leaf
      localparam integer LEAF_BANK = node - TREE_LEAVES;
      assign bank_node_valid[node] = bank_leaf[LEAF_BANK];
      assign bank_node_index[node] = LEAF_BANK[BANK_IDX_W-1:0];
      assign bank_node_open[node]  = open_leaf[LEAF_BANK];
    end
    for (node = 1; node < TREE_LEAVES; node = node + 1) begin : g_bank_node
      assign bank_node_valid[node] = bank_node_valid[2*node] || bank_node_valid[2*node+1];
      assign bank_node_index[node] =
          bank_node_valid[2*node] ? bank_node_index[2*node] : bank_node_index[2*node+1];
      assign bank_node_open[node] =
          bank_node_valid[2*node] ? bank_node_open[2*node] : bank_node_open[2*node+1];
    end
  endgenerate

  // SELF-REFRESH ENTRY AND EXIT
  reg [IDLE_W-1:0] idle_count_q;
  wire idle_expired = cfg_sr_idle != {IDLE_W{1'b0}} && idle_count_q >= cfg_sr_idle;
  wire sr_wanted = init_ref_enable && (cfg_sr_req || idle_expired) && pc_idle;
  wire sr_leave = any_busy || (!cfg_sr_req && cfg_sr_idle == {IDLE_W{1'b0}});
  reg [SR_STATE_W-1:0] sr_state_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= {IDLE_W{1'b0}};
    end else if (!pc_idle || sr_state_q != SR_RUN) begin
      idle_count_q <= {IDLE_W{1'b0}};
    end else if (idle_count_q != {IDLE_W{1'b1}}) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  always @(*) begin
    sr_state_next = sr_state_q;
    case (sr_state_q)
      SR_RUN:  if (sr_wanted) sr_state_next = SR_PAY;
      SR_PAY: begin
        if (!pc_idle) sr_state_next = SR_RUN;
        else if (!any_owed) sr_state_next = SR_CLOSE;
      end
      SR_CLOSE: begin
        if (!pc_idle) sr_state_next = SR_RUN;
        else if (any_owed) sr_state_next = SR_PAY;
        else if (bk_open == {NUM_BANKS{1'b0}}) sr_state_next = SR_ENTER;
      end
      SR_ENTER: begin
        if (ack_sre) sr_state_next = SR_IN;
        else if (!pc_idle) sr_state_next = SR_RUN;
        else if (any_owed) sr_state_next = SR_PAY;
      end
      SR_IN:   if (sr_leave) sr_state_next = SR_EXIT;
      SR_EXIT: if (ack_srx) sr_state_next = SR_RUN;
      default: sr_state_next = SR_RUN;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_state_q <= SR_RUN;
    end else begin
      sr_state_q <= sr_state_next;
    end
  end

  // EXIT TIME
  // Counts tXS in slots, two per clock, from the SRX on the port.
  reg [RSD_TIMER_W-1:0] xs_left_q;
  wire xs_running = xs_left_q != {RSD_TIMER_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xs_left_q <= {RSD_TIMER_W{1'b0}};
    end else if (ack_srx) begin
      xs_left_q <= cfg_t_xs;
    end else if (xs_left_q > {{(RSD_TIMER_W - 1) {1'b0}}, 1'b1}) begin
      xs_left_q <= xs_left_q - {{(RSD_TIMER_W - 2) {1'b0}}, 2'd2};
    end else begin
      xs_left_q <= {RSD_TIMER_W{1'b0}};
    end
  end

  // REQUEST
  reg req_valid_next;
  reg [RSD_ROW_CMD_W-1:0] req_cmd_next;
  reg [RSD_BANK_W-1:0] req_bank_next;
  reg req_forced_next;
  reg req_quiesce_ok_next;  // may go out while only forced refresh is allowed

  always @(*) begin
    req_valid_next  = 1'b0;
    req_cmd_next    = pick_open ? RSD_CMD_PRE : RSD_CMD_REFPB;
    req_bank_next   = pick_bank;
    req_forced_next = 1'b0;
    req_quiesce_ok_next = 1'b1;
    case (sr_state_q)
      SR_RUN: begin
        if (all_bank_mode) begin
          req_valid_next  = 1'b1;
          req_cmd_next    = (|bk_open) ? RSD_CMD_PREA : RSD_CMD_REFAB;
          req_forced_next = 1'b1;
        end else begin
          // A pull-in, or a PRE of an unforced bank, picked before the state moved is dropped.
          req_valid_next = pick_found && (top_key_s2 > LEVEL_ZERO || pull_allowed) &&
              !(pick_open && (top_key_s2 < KEY_FORCED || yielding)) &&
              !(forced_wait_s2 && top_key_s2 < KEY_FORCED);
          req_forced_next = top_key_s2 >= KEY_FORCED && !yielding;
          req_quiesce_ok_next = req_forced_next;
        end
      end
      SR_PAY: begin
        req_forced_next = 1'b1;
        if (all_bank_pay) begin
          req_valid_next = 1'b1;
          req_cmd_next = (|bk_open) ? RSD_CMD_PREA : RSD_CMD_REFAB;
          req_quiesce_ok_next = many_forced_q && !yielding;
        end else begin
          req_valid_next = pick_found && top_key_s2 > LEVEL_ZERO;
          req_quiesce_ok_next = top_key_s2 >= KEY_FORCED;
        end
      end
      SR_CLOSE: begin
        req_valid_next  = |bk_open;
        req_cmd_next    = RSD_CMD_PREA;
        req_forced_next = 1'b1;
      end
      SR_ENTER: begin
        req_valid_next  = 1'b1;
        req_cmd_next    = RSD_CMD_SRE;
        req_forced_next = 1'b1;
      end
      SR_EXIT: begin
        req_valid_next  = 1'b1;
        req_cmd_next    = RSD_CMD_SRX;
        req_forced_next = 1'b1;
      end
      default: req_valid_next = 1'b0;
    endcase
  end

  // The acked request is still in the register for one clock, so it is masked with the ack, and
  // the next request waits until the moved debt has passed the three pick stages.
  reg req_valid_q;
  reg [RSD_ROW_CMD_W-1:0] req_cmd_q;
  reg [RSD_BANK_W-1:0] req_bank_q;
  reg req_forced_q;
  reg req_quiesce_ok_q;
  reg ack_q;
  reg ack_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_cmd_q <= RSD_CMD_REFPB;
      req_bank_q <= {RSD_BANK_W{1'b0}};
      req_forced_q <= 1'b0;
      req_quiesce_ok_q <= 1'b0;
      ack_q <= 1'b0;
      ack_late_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_next && !sc_ref_ack && !ack_q && !ack_late_q;
      req_cmd_q <= req_cmd_next;
      req_bank_q <= req_bank_next;
      req_forced_q <= req_forced_next;
      req_quiesce_ok_q <= req_quiesce_ok_next;
      ack_q <= sc_ref_ack;
      ack_late_q <= ack_q;
    end
  end

  // SRE GATE
  // The SRE is withheld in any clock that sees a busy port, queue or owed bank, so no request
  // handshaked two clocks before an SRE is still outstanding at it.
  wire sre_blocked = req_cmd_q == RSD_CMD_SRE && (!pc_idle || any_owed);

  // During an update only refresh at the forced level goes out, so the ack bound has no term for
  // unforced REFpbs or an entry paying owed banks.
  wire quiesce_blocked = init_ref_forced && !req_quiesce_ok_q;

  // OUTPUTS
  assign ref_req_valid = req_valid_q && !sc_ref_ack && init_ref_enable && !sre_blocked &&
      !quiesce_blocked;
  assign ref_req_cmd = req_cmd_q;
  assign ref_req_bank = req_bank_q;
  assign ref_req_forced = req_forced_q;
  assign ref_hold = (all_bank_mode || sr_state_q != SR_RUN) ? {NUM_BANKS{1'b1}} : forced_live;
  assign ref_forced_any = |forced_live;
  assign ref_rate = rate_q;
  assign ref_in_sr = sr_state_q == SR_IN || bk_in_sr;
  assign ref_sr_busy = sr_state_q == SR_IN || sr_state_q == SR_EXIT || xs_running;
  assign ref_debt_err = debt_err_q;

endmodule
