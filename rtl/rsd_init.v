// Power-up table sequencer, PHY updates and the channel stop.
module rsd_init (
    clk,
    rst_n,
    cfg_init_start,
    cfg_table_len,
    cfg_update_interval,
    csr_table_we,
    csr_table_addr,
    csr_table_wdata,
    init_table_rdata,
    phy_init_complete,
    phy_update_req,
    phy_update_ack,
    ctrl_update_req,
    ctrl_update_ack,
    pc_quiet,
    pc_init_ack,
    ref_forced_any,
    init_req_valid,
    init_req_cmd,
    init_req_mr,
    init_req_value,
    init_stop,
    init_ready,
    init_busy,
    init_in_update,
    init_update_err,
    init_ref_enable,
    init_ref_forced
);

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer TABLE_DEPTH = 32;
  localparam integer TABLE_ADDR_W = 5;
  localparam integer TABLE_W = 32;
  localparam integer WAIT_W = 24;
  localparam [WAIT_W-1:0] WAIT_LAST = 24'd2;  // ST_WAIT holds down to this count
  localparam [TABLE_W-1:0] TABLE_RESERVED = 32'h3f00_0000;  // bits 29:24 read as zero
  localparam integer INTERVAL_W = 24;
  localparam integer HOLD_W = 10;

  // Table entry: [31:30] kind, [11:8] MR number, [7:0] MR value, [23:0] wait in clocks
  localparam [1:0] KIND_WAIT = 2'd0;
  localparam [1:0] KIND_MRS = 2'd1;
  localparam [1:0] KIND_PREA = 2'd2;
  localparam [1:0] KIND_REFAB = 2'd3;

  // The first wait covers a REFab or a write in flight at reset: tRFCab plus write to precharge, in clocks.
  localparam integer RESET_WAIT = (RSD_TRFCAB_PS + RSD_TWR2PRE_PS + RSD_CLOCK_PS - 1) / RSD_CLOCK_PS;
  localparam integer MRD_WAIT = (RSD_TMRD_PS + RSD_CLOCK_PS - 1) / RSD_CLOCK_PS;
  localparam integer DEFAULT_LEN = 12;
  // An update may be held for 1 us, 400 clocks.
  localparam integer HOLD_MAX = RSD_UPDATE_HOLD_MAX_PS / RSD_CLOCK_PS;

  // Sequencer states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_PHY_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_STEP = 3'd2;
  localparam [STATE_W-1:0] ST_ISSUE = 3'd3;
  localparam [STATE_W-1:0] ST_WAIT = 3'd4;
  localparam [STATE_W-1:0] ST_RUN = 3'd5;

  // Update states
  localparam integer UPD_W = 3;
  localparam [UPD_W-1:0] UPD_NONE = 3'd0;
  localparam [UPD_W-1:0] UPD_QUIESCE = 3'd1;
  localparam [UPD_W-1:0] UPD_PHY_ACK = 3'd2;
  localparam [UPD_W-1:0] UPD_CTRL_REQ = 3'd3;
  localparam [UPD_W-1:0] UPD_RESUME = 3'd4;
  localparam [UPD_W-1:0] UPD_DRAIN = 3'd5;

  input wire clk;
  input wire rst_n;

  // REGISTERS
  input wire cfg_init_start;
  input wire [TABLE_ADDR_W:0] cfg_table_len;
  input wire [INTERVAL_W-1:0] cfg_update_interval;  // clocks, 0 disables
  input wire csr_table_we;
  input wire [TABLE_ADDR_W-1:0] csr_table_addr;
  input wire [TABLE_W-1:0] csr_table_wdata;
  output wire [TABLE_W-1:0] init_table_rdata;

  // PHY
  input wire phy_init_complete;
  input wire phy_update_req;
  output wire phy_update_ack;
  output wire ctrl_update_req;
  input wire ctrl_update_ack;

  // PSEUDO-CHANNELS
  input wire [RSD_NUM_PC-1:0] pc_quiet;
  input wire [RSD_NUM_PC-1:0] pc_init_ack;
  input wire [RSD_NUM_PC-1:0] ref_forced_any;
  output wire [RSD_NUM_PC-1:0] init_req_valid;  // per PC, low once that PC has issued
  output wire [RSD_ROW_CMD_W-1:0] init_req_cmd;
  output wire [RSD_MR_NUM_W-1:0] init_req_mr;
  output wire [RSD_MR_VALUE_W-1:0] init_req_value;
  output wire init_stop;
  output wire init_ready;
  output wire init_busy;
  output wire init_in_update;
  output wire init_update_err;
  output wire init_ref_enable;  // refresh may be issued
  output wire init_ref_forced;  // only refresh at the forced level may be issued

  integer index;

  // TABLE
  reg [TABLE_W-1:0] table_q[0:TABLE_DEPTH-1];

  function automatic [TABLE_W-1:0] default_entry;
    input integer position;
    begin
      case (position)
        0: default_entry = {KIND_WAIT, 6'd0, RESET_WAIT[WAIT_W-1:0]};
        1: default_entry = {KIND_PREA, 30'd0};
        2: default_entry = {KIND_WAIT, 6'd0, MRD_WAIT[WAIT_W-1:0]};
        3: default_entry = {KIND_MRS, 18'd0, 4'd0, 8'h0e};
        4: default_entry = {KIND_MRS, 18'd0, 4'd1, 8'h08};
        5: default_entry = {KIND_MRS, 18'd0, 4'd2, 8'h00};
        6: default_entry = {KIND_MRS, 18'd0, 4'd3, 8'h00};
        7: default_entry = {KIND_MRS, 18'd0, 4'd4, 8'h00};
        8: default_entry = {KIND_MRS, 18'd0, 4'd5, 8'h00};
        9: default_entry = {KIND_MRS, 18'd0, 4'd6, 8'h00};
        10: default_entry = {KIND_REFAB, 30'd0};
        11: default_entry = {KIND_REFAB, 30'd0};
        default: default_entry = {KIND_WAIT, 30'd0};
      endcase
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < TABLE_DEPTH; index = index + 1) begin
        table_q[index] <= default_entry(index);
      end
    end else if (csr_table_we) begin
      table_q[csr_table_addr] <= csr_table_wdata & ~TABLE_RESERVED;
    end
  end

  // Table read
  // The entry is read into a flop from the address of the APB setup phase, so the read mux and its
  // address fan-out end at a flop and the register block takes the entry in the access phase.
  reg [TABLE_W-1:0] table_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rdata_q <= {TABLE_W{1'b0}};
    end else begin
      table_rdata_q <= table_q[csr_table_addr];
    end
  end

  assign init_table_rdata = table_rdata_q;

  // SEQUENCER
  reg [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_next;
  reg [TABLE_ADDR_W:0] step_q;
  reg [WAIT_W-1:0] wait_q;
  reg [RSD_ROW_CMD_W-1:0] entry_cmd;
  reg [RSD_MR_NUM_W-1:0] entry_mr;
  reg [RSD_MR_VALUE_W-1:0] entry_value;
  reg [RSD_NUM_PC-1:0] acked_q;
  // Each kind reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLE_W-1:0] table_entry = table_q[step_q[TABLE_ADDR_W-1:0]];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RSD_NUM_PC-1:0] acked_now = acked_q | pc_init_ack;
  wire issue_done = &acked_now;
  // A wait of N clocks spends its step clock and N - 1 clocks in ST_WAIT, so a wait of zero or one
  // takes the step clock alone.
  wire short_wait = table_entry[WAIT_W-1:1] == {(WAIT_W - 1) {1'b0}};
  wire table_end = step_q >= cfg_table_len || step_q == TABLE_DEPTH[TABLE_ADDR_W:0];
  wire [1:0] table_kind = table_entry[TABLE_W-1-:2];

  always @(*) begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: if (cfg_init_start) state_next = ST_PHY_WAIT;
      ST_PHY_WAIT: if (phy_init_complete) state_next = ST_STEP;
      ST_STEP: begin
        if (table_end) state_next = ST_RUN;
        else if (table_kind != KIND_WAIT) state_next = ST_ISSUE;
        else if (!short_wait) state_next = ST_WAIT;
      end
      ST_ISSUE: if (issue_done) state_next = ST_STEP;
      ST_WAIT: if (wait_q <= WAIT_LAST) state_next = ST_STEP;
      default: state_next = ST_RUN;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= {(TABLE_ADDR_W + 1) {1'b0}};
      wait_q <= {WAIT_W{1'b0}};
      entry_cmd <= RSD_CMD_REFAB;
      entry_mr <= {RSD_MR_NUM_W{1'b0}};
      entry_value <= {RSD_MR_VALUE_W{1'b0}};
      acked_q <= {RSD_NUM_PC{1'b0}};
    end else begin
      state_q <= state_next;
      case (state_q)
        ST_PHY_WAIT: step_q <= {(TABLE_ADDR_W + 1) {1'b0}};
        ST_STEP: begin
          acked_q <= {RSD_NUM_PC{1'b0}};
          if (!table_end) begin
            entry_cmd <= table_kind == KIND_MRS ? RSD_CMD_MRS :
                         table_kind == KIND_PREA ? RSD_CMD_PREA : RSD_CMD_REFAB;
            entry_mr <= table_entry[8+:RSD_MR_NUM_W];
            entry_value <= table_entry[0+:RSD_MR_VALUE_W];
            wait_q <= table_entry[WAIT_W-1:0];
            step_q <= step_q + 1'b1;
          end
        end
        ST_ISSUE: acked_q <= acked_now;
        ST_WAIT: if (wait_q > WAIT_LAST) wait_q <= wait_q - 1'b1;
        default: ;
      endcase
    end
  end

  // Each PC sees the request until its own ack, which includes the ack clock, so a PC that issues
  // early never issues the entry again while the other one waits for its timing.
  assign init_req_valid = {RSD_NUM_PC{state_q == ST_ISSUE}} & ~acked_now;
  assign init_req_cmd = entry_cmd;
  assign init_req_mr = entry_mr;
  assign init_req_value = entry_value;
  assign init_ready = state_q == ST_RUN;
  assign init_busy = state_q != ST_IDLE && state_q != ST_RUN;

  // UPDATES
  // The PHY ack waits for the forced refreshes, so back-to-back updates cannot run the debt past its limit.
  // A controller update starts only with no bank forced and then waits for the drain alone, so a tick
  // in its quiesce cannot stretch it. Banks forced by that tick are refreshed after the update.
  // A PHY request that comes during a controller update waits for all of it. Taking the quiesce over
  // would leave its counted clocks in the age wait once per PHY request, which S does not cover.
  reg [UPD_W-1:0] upd_q;
  reg [UPD_W-1:0] upd_next;
  reg from_phy_q;
  reg [INTERVAL_W-1:0] interval_q;
  reg [HOLD_W-1:0] hold_q;
  reg [1:0] settle_q;
  reg update_err_q;
  wire interval_due = cfg_update_interval != {INTERVAL_W{1'b0}} && interval_q >= cfg_update_interval;
  wire forced_wait = from_phy_q && (|ref_forced_any);
  wire quiet = (&pc_quiet) && !forced_wait && settle_q == 2'd3;
  wire phy_start = state_q == ST_RUN && phy_update_req;
  wire interval_start = state_q == ST_RUN && interval_due && !(|ref_forced_any);

  always @(*) begin
    upd_next = upd_q;
    case (upd_q)
      UPD_NONE: if (phy_start || interval_start) upd_next = UPD_QUIESCE;
      UPD_QUIESCE: if (quiet) upd_next = UPD_DRAIN;
      UPD_DRAIN: if (settle_q == 2'd3) upd_next = from_phy_q ? UPD_PHY_ACK : UPD_CTRL_REQ;
      UPD_PHY_ACK: if (!phy_update_req) upd_next = UPD_RESUME;
      UPD_CTRL_REQ: if (ctrl_update_ack) upd_next = UPD_RESUME;
      default: upd_next = UPD_NONE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_q <= UPD_NONE;
      from_phy_q <= 1'b0;
      interval_q <= {INTERVAL_W{1'b0}};
      hold_q <= {HOLD_W{1'b0}};
      settle_q <= 2'd0;
      update_err_q <= 1'b0;
    end else begin
      update_err_q <= 1'b0;
      if (upd_q == UPD_NONE || upd_q == UPD_RESUME || (upd_q == UPD_QUIESCE && quiet))
        settle_q <= 2'd0;
      else if (settle_q != 2'd3) settle_q <= settle_q + 1'b1;

      if (upd_q == UPD_NONE && state_q == ST_RUN && interval_q != {INTERVAL_W{1'b1}}) begin
        interval_q <= interval_q + 1'b1;
      end

      upd_q <= upd_next;
      case (upd_q)
        UPD_NONE: if (phy_start || interval_start) from_phy_q <= phy_start;
        UPD_QUIESCE: hold_q <= {HOLD_W{1'b0}};
        UPD_CTRL_REQ: interval_q <= {INTERVAL_W{1'b0}};
        default: ;
      endcase

      // hold of either update
      if (upd_q == UPD_PHY_ACK || upd_q == UPD_CTRL_REQ) begin
        if (hold_q != {HOLD_W{1'b1}}) hold_q <= hold_q + 1'b1;
        if (hold_q == HOLD_MAX[HOLD_W-1:0]) update_err_q <= 1'b1;
      end
    end
  end

  assign phy_update_ack  = upd_q == UPD_PHY_ACK;
  assign ctrl_update_req = upd_q == UPD_CTRL_REQ;
  assign init_in_update  = upd_q != UPD_NONE;
  assign init_update_err = update_err_q;

  // PSEUDO-CHANNEL CONTROLS
  // Refresh runs from READY on, and stops while the PHY owns the channel.
  // A refresh picked before the ack would reach the port after it, so refresh stops in the drain
  // clocks before the ack as well. Stop holds every PC while the table has not run and while an
  // update is open. Both are flops loaded from the next state, so they change in the same clock as
  // the state and reach the scheduler from a flop.
  // From the clock a PHY request is seen, and through a controller quiesce, only refresh at the
  // forced level may go out, so nothing but forced refresh stands between a request and its ack.
  reg ref_enable_q;
  reg forced_only_q;
  reg stop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_enable_q <= 1'b0;
      forced_only_q <= 1'b0;
      stop_q <= 1'b1;
    end else begin
      ref_enable_q <= state_next == ST_RUN && upd_next != UPD_DRAIN &&
          upd_next != UPD_PHY_ACK && upd_next != UPD_CTRL_REQ;
      forced_only_q <= upd_next != UPD_NONE || phy_update_req;
      stop_q <= state_next != ST_RUN || upd_next != UPD_NONE;
    end
  end

  assign init_ref_enable = ref_enable_q;
  assign init_ref_forced = forced_only_q;
  assign init_stop = stop_q;

endmodule
