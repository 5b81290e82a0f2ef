// Per-PC refresh debt, temperature rate, all-bank fallback and self-refresh.
module rsd_ref #(
    parameter integer NUM_BANKS   = 48,
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    init_ref_enable,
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

  localparam integer BANK_IDX_W = $clog2(NUM_BANKS);
  localparam integer IDLE_W = 16;
  localparam integer HALF_BANKS_INT = NUM_BANKS / 2;
  localparam [BANK_IDX_W:0] HALF_BANKS = HALF_BANKS_INT[BANK_IDX_W:0];

  // Debt levels of the refresh policy
  localparam signed [RSD_DEBT_W-1:0] DEBT_FORCED = 5'sd6;
  localparam signed [RSD_DEBT_W-1:0] DEBT_HIGH = 5'sd4;
  localparam signed [RSD_DEBT_W-1:0] DEBT_OWED = 5'sd1;
  localparam signed [RSD_DEBT_W-1:0] DEBT_PULL_MIN = -5'sd6;  // a pull-in leaves at least -7
  localparam signed [RSD_DEBT_W-1:0] DEBT_MIN = -5'sd8;
  localparam signed [RSD_DEBT_W-1:0] DEBT_MAX = 5'sd8;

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

  // TEMPERATURE RATE
  reg [1:0] rate_q;
  reg [1:0] rate_next;
  wire [8:0] temp_2x_low = {1'b0, cfg_temp_2x} - {5'd0, cfg_temp_hyst};
  wire [8:0] temp_4x_low = {1'b0, cfg_temp_4x} - {5'd0, cfg_temp_hyst};
  wire temp_at_2x = temperature >= cfg_temp_2x;
  wire temp_at_4x = temperature >= cfg_temp_4x;
  wire temp_below_2x = {1'b0, temperature} < temp_2x_low;
  wire temp_below_4x = {1'b0, temperature} < temp_4x_low;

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

  // TICK
  // Intervals run from READY and count clocks since the last tick. A rate change applies the new
  // length to the interval under way, and an interval that is already longer ticks once per clock
  // until it has caught up, which is the schedule the DRAM's own refresh window follows.
  reg started_q;
  reg [RSD_REFI_W-1:0] elapsed_q;
  wire [RSD_REFI_W-1:0] tick_period = cfg_t_refi >> (rate_q + 2'd1);
  wire [RSD_REFI_W-1:0] elapsed_next = elapsed_q + 1'b1;
  wire tick = started_q && (elapsed_next >= tick_period);
  reg [SR_STATE_W-1:0] sr_state_q;
  wire tick_counts = tick && (sr_state_q != SR_IN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      elapsed_q <= {RSD_REFI_W{1'b0}};
    end else begin
      if (init_ref_enable) started_q <= 1'b1;
      if (!started_q) elapsed_q <= {RSD_REFI_W{1'b0}};
      else if (tick) elapsed_q <= elapsed_next - tick_period;
      else elapsed_q <= elapsed_next;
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

  // DEBT
  reg signed [RSD_DEBT_W-1:0] debt_q[0:NUM_BANKS-1];
  wire ack_refpb = sc_ref_ack && sc_ref_cmd == RSD_CMD_REFPB;
  wire ack_refab = sc_ref_ack && sc_ref_cmd == RSD_CMD_REFAB;
  wire ack_sre = sc_ref_ack && sc_ref_cmd == RSD_CMD_SRE;
  wire ack_srx = sc_ref_ack && sc_ref_cmd == RSD_CMD_SRX;
  reg debt_err_q;
  reg debt_err_next;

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
            + {{(RSD_DEBT_W-1){1'b0}}, tick_counts}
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
  reg [NUM_BANKS-1:0] high_q;
  reg [NUM_BANKS-1:0] owed_q;
  reg [NUM_BANKS-1:0] pull_q;
  reg [NUM_BANKS-1:0] floor_q;  // at -8, so a REFab must wait
  reg more_than_half_q;
  reg [BANK_IDX_W:0] forced_count;

  always @(*) begin
    forced_count = {(BANK_IDX_W + 1) {1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      forced_count = forced_count + {{BANK_IDX_W{1'b0}}, forced_q[bank]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_q <= {NUM_BANKS{1'b0}};
      high_q <= {NUM_BANKS{1'b0}};
      owed_q <= {NUM_BANKS{1'b0}};
      pull_q <= {NUM_BANKS{1'b0}};
      floor_q <= {NUM_BANKS{1'b0}};
      more_than_half_q <= 1'b0;
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        forced_q[bank] <= debt_q[bank] >= DEBT_FORCED;
        high_q[bank]   <= debt_q[bank] >= DEBT_HIGH;
        owed_q[bank]   <= debt_q[bank] >= DEBT_OWED;
        pull_q[bank]   <= debt_q[bank] >= DEBT_PULL_MIN && !busy_q[bank];
        floor_q[bank]  <= debt_q[bank] <= DEBT_MIN;
      end
      more_than_half_q <= forced_count > HALF_BANKS;
    end
  end

  // SELF-REFRESH ENTRY AND EXIT
  reg [IDLE_W-1:0] idle_count_q;
  wire any_busy = |busy_q;
  wire idle_expired = cfg_sr_idle != {IDLE_W{1'b0}} && idle_count_q >= cfg_sr_idle;
  wire sr_wanted = init_ref_enable && (cfg_sr_req || idle_expired) && !any_busy;
  wire sr_leave = any_busy || !(cfg_sr_req || cfg_sr_idle != {IDLE_W{1'b0}});
  reg [SR_STATE_W-1:0] sr_state_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= {IDLE_W{1'b0}};
    end else if (any_busy || sr_state_q != SR_RUN) begin
      idle_count_q <= {IDLE_W{1'b0}};
    end else if (idle_count_q != {IDLE_W{1'b1}}) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  always @(*) begin
    sr_state_next = sr_state_q;
    case (sr_state_q)
      SR_RUN: if (sr_wanted) sr_state_next = SR_PAY;
      SR_PAY: begin
        if (any_busy) sr_state_next = SR_RUN;
        else if (owed_q == {NUM_BANKS{1'b0}}) sr_state_next = SR_CLOSE;
      end
      SR_CLOSE: begin
        if (any_busy) sr_state_next = SR_RUN;
        else if (bk_open == {NUM_BANKS{1'b0}}) sr_state_next = SR_ENTER;
      end
      SR_ENTER: if (ack_sre) sr_state_next = SR_IN;
      SR_IN: if (sr_leave) sr_state_next = SR_EXIT;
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

  // REQUEST SELECTION
  // Banks are picked by class, forced first, and by index inside a class.
  reg [BANK_IDX_W:0] owed_count;
  wire all_bank_pay = owed_count > HALF_BANKS && !(|floor_q);
  wire all_bank_mode = more_than_half_q && !(|floor_q);
  wire refab_pending = all_bank_mode || (sr_state_q == SR_PAY && all_bank_pay);
  wire [NUM_BANKS-1:0] closed = ~bk_open;
  wire [NUM_BANKS-1:0] forced_open = forced_q & bk_open;
  wire [NUM_BANKS-1:0] forced_ready = forced_q & closed & bk_refpb_ok;
  wire [NUM_BANKS-1:0] high_ready = high_q & closed & bk_refpb_ok;
  wire [NUM_BANKS-1:0] owed_ready = owed_q & closed & bk_refpb_ok;
  wire [NUM_BANKS-1:0] pull_ready = pull_q & closed & bk_refpb_ok;

  always @(*) begin
    owed_count = {(BANK_IDX_W + 1) {1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owed_count = owed_count + {{BANK_IDX_W{1'b0}}, owed_q[bank]};
    end
  end

  reg req_valid_next;
  reg [RSD_ROW_CMD_W-1:0] req_cmd_next;
  reg [RSD_BANK_W-1:0] req_bank_next;
  reg req_forced_next;
  reg [NUM_BANKS-1:0] pick_mask;
  reg [RSD_BANK_W-1:0] pick_bank;
  reg pick_found;

  always @(*) begin
    pick_mask = pull_ready;
    if (|forced_open) pick_mask = forced_open;
    else if (|forced_ready) pick_mask = forced_ready;
    else if (|high_ready) pick_mask = high_ready;
    else if (|owed_ready) pick_mask = owed_ready;
    else if (refab_pending || sr_state_q != SR_RUN) pick_mask = {NUM_BANKS{1'b0}};
  end

  always @(*) begin
    pick_found = 1'b0;
    pick_bank  = {RSD_BANK_W{1'b0}};
    for (bank = NUM_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (pick_mask[bank]) begin
        pick_found = 1'b1;
        pick_bank  = bank[RSD_BANK_W-1:0];
      end
    end
  end

  always @(*) begin
    req_valid_next  = 1'b0;
    req_cmd_next    = RSD_CMD_REFPB;
    req_bank_next   = pick_bank;
    req_forced_next = 1'b0;
    case (sr_state_q)
      SR_PAY: begin
        req_valid_next  = |owed_q;
        req_forced_next = 1'b1;
        if (all_bank_pay) begin
          req_cmd_next = (|bk_open) ? RSD_CMD_PREA : RSD_CMD_REFAB;
        end else begin
          req_valid_next = pick_found;
          req_cmd_next   = (|forced_open) ? RSD_CMD_PRE : RSD_CMD_REFPB;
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
      SR_IN: req_valid_next = 1'b0;
      default: begin
        if (all_bank_mode) begin
          req_valid_next  = 1'b1;
          req_cmd_next    = (|bk_open) ? RSD_CMD_PREA : RSD_CMD_REFAB;
          req_forced_next = 1'b1;
        end else if (pick_found) begin
          req_valid_next  = 1'b1;
          req_cmd_next    = (|forced_open) ? RSD_CMD_PRE : RSD_CMD_REFPB;
          req_forced_next = |(forced_q & pick_mask);
        end
      end
    endcase
  end

  // The acked request is still in the register for one clock, so it is masked with the ack, and
  // the next request is formed only after the debt has moved.
  reg req_valid_q;
  reg [RSD_ROW_CMD_W-1:0] req_cmd_q;
  reg [RSD_BANK_W-1:0] req_bank_q;
  reg req_forced_q;
  reg ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_cmd_q <= RSD_CMD_REFPB;
      req_bank_q <= {RSD_BANK_W{1'b0}};
      req_forced_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_next && !sc_ref_ack && !ack_q;
      req_cmd_q <= req_cmd_next;
      req_bank_q <= req_bank_next;
      req_forced_q <= req_forced_next;
      ack_q <= sc_ref_ack;
    end
  end

  // OUTPUTS
  assign ref_req_valid = req_valid_q && !sc_ref_ack && init_ref_enable;
  assign ref_req_cmd = req_cmd_q;
  assign ref_req_bank = req_bank_q;
  assign ref_req_forced = req_forced_q;
  assign ref_hold = (all_bank_mode || sr_state_q != SR_RUN) ? {NUM_BANKS{1'b1}} : forced_q;
  assign ref_forced_any = |forced_q;
  assign ref_rate = rate_q;
  assign ref_in_sr = sr_state_q == SR_IN || bk_in_sr;
  assign ref_sr_busy = sr_state_q == SR_IN || sr_state_q == SR_EXIT || xs_running;
  assign ref_debt_err = debt_err_q;

endmodule
