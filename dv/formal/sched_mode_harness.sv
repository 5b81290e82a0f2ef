// Free queue, bank, refresh and initialization inputs around rsd_sched for the mode bound.
module sched_mode_harness #(
    parameter integer NUM_BANKS = 4,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer ROW_W = 1,
    parameter integer MODE_BOUND = 32
) (
    input logic clk,
    input logic rst_n,

    // POLICY
    input logic [1:0] cfg_row_policy,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_high,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_low,
    input logic [8:0] cfg_idle_close,
    input logic [8:0] cfg_t_rcd,
    input logic [8:0] cfg_t_ccdl,

    // QUEUE ENTRIES
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_rd_chunk,
    input logic [QUEUE_DEPTH-1:0] rq_rd_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_wr_chunk,
    input logic [QUEUE_DEPTH-1:0] rq_wr_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [3:0] rq_hold_pos,

    // BANK FLAGS
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS-1:0] bk_idle,
    input logic [NUM_BANKS-1:0] bk_act_ok,
    input logic [NUM_BANKS-1:0] bk_pre_ok,
    input logic [NUM_BANKS-1:0] bk_refpb_ok,
    input logic [2*NUM_BANKS-1:0] bk_rd_ok,
    input logic [2*NUM_BANKS-1:0] bk_wr_ok,
    input logic bk_prea_ok,
    input logic bk_refab_ok,
    input logic bk_mrs_ok,
    input logic bk_sre_ok,
    input logic bk_srx_ok,

    // REFRESH AND INITIALIZATION
    input logic ref_req_valid,
    input logic [2:0] ref_req_cmd,
    input logic [5:0] ref_req_bank,
    input logic ref_req_forced,
    input logic init_stop,
    input logic init_req_valid,
    input logic [2:0] init_req_cmd,
    input logic [3:0] init_req_mr,
    input logic [7:0] init_req_value
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer SLOTS = RSD_NUM_SLOTS;

  // RESET
  // Reset is held in the first clock only.
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_q);
  end

  // The timing registers are locked while the scheduler runs.
  logic [8:0] t_rcd_q;
  logic [8:0] t_ccdl_q;

  always @(posedge clk) begin
    t_rcd_q  <= cfg_t_rcd;
    t_ccdl_q <= cfg_t_ccdl;
  end

  always @(*) begin
    if (!first_q) assume (cfg_t_rcd == t_rcd_q && cfg_t_ccdl == t_ccdl_q);
  end

  // SCHEDULER
  logic sc_ref_ack;
  logic sc_init_ack;
  logic sc_row_valid;
  logic [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  logic [RSD_BANK_W-1:0] sc_row_bank;
  logic [ROW_W-1:0] sc_row_row;
  logic [RSD_MR_NUM_W-1:0] sc_row_mr;
  logic [RSD_MR_VALUE_W-1:0] sc_row_value;
  logic [SLOTS-1:0] sc_col_valid;
  logic [SLOTS-1:0] sc_col_write;
  logic [SLOTS-1:0] sc_col_ap;
  logic [SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  logic [SLOTS*RSD_COL_W-1:0] sc_col_col;
  logic [SLOTS*ENTRY_W-1:0] sc_col_entry;
  logic [SLOTS*RSD_POS_W-1:0] sc_col_pos;
  logic sc_write_mode;
  logic sc_stat_turnaround;
  logic [SLOTS-1:0] sc_stat_row_hit;

  rsd_sched #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_policy(cfg_row_policy),
      .cfg_wr_high(cfg_wr_high),
      .cfg_wr_low(cfg_wr_low),
      .cfg_idle_close(cfg_idle_close),
      .cfg_t_rcd(cfg_t_rcd),
      .cfg_t_ccdl(cfg_t_ccdl),
      .rq_rd_pend(rq_rd_pend),
      .rq_rd_issue(rq_rd_issue),
      .rq_rd_bank(rq_rd_bank),
      .rq_rd_row(rq_rd_row),
      .rq_rd_chunk(rq_rd_chunk),
      .rq_rd_hit(rq_rd_hit),
      .rq_rd_older(rq_rd_older),
      .rq_rd_urgent(rq_rd_urgent),
      .rq_wr_pend(rq_wr_pend),
      .rq_wr_issue(rq_wr_issue),
      .rq_wr_bank(rq_wr_bank),
      .rq_wr_row(rq_wr_row),
      .rq_wr_chunk(rq_wr_chunk),
      .rq_wr_hit(rq_wr_hit),
      .rq_wr_older(rq_wr_older),
      .rq_wr_urgent(rq_wr_urgent),
      .rq_hold_pos(rq_hold_pos),
      .bk_open(bk_open),
      .bk_idle(bk_idle),
      .bk_act_ok(bk_act_ok),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .ref_req_valid(ref_req_valid),
      .ref_req_cmd(ref_req_cmd),
      .ref_req_bank(ref_req_bank),
      .ref_req_forced(ref_req_forced),
      .sc_ref_ack(sc_ref_ack),
      .init_stop(init_stop),
      .init_req_valid(init_req_valid),
      .init_req_cmd(init_req_cmd),
      .init_req_mr(init_req_mr),
      .init_req_value(init_req_value),
      .sc_init_ack(sc_init_ack),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_row_mr(sc_row_mr),
      .sc_row_value(sc_row_value),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .sc_col_col(sc_col_col),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .sc_write_mode(sc_write_mode),
      .sc_stat_turnaround(sc_stat_turnaround),
      .sc_stat_row_hit(sc_stat_row_hit)
  );

  // MODE BOUND
  rsd_sched_formal_props #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MODE_BOUND (MODE_BOUND)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(cfg_t_rcd),
      .cfg_t_ccdl(cfg_t_ccdl),
      .rq_rd_issue(rq_rd_issue),
      .rq_rd_urgent(rq_rd_urgent),
      .rq_wr_issue(rq_wr_issue),
      .rq_wr_urgent(rq_wr_urgent),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .sc_write_mode(sc_write_mode),
      .mode_dwell_q(u_sched.mode_dwell_q),
      .extend_count_q(u_sched.extend_count_q)
  );

  // STAGE 1 VIEW
  // The shadow of the urgent entries that wait is the urgency the mode logic
  // uses, one clock after the queue shows it.
  always @(posedge clk) begin
    if (rst_n) begin
      l_read_urgent : assert (u_props.rd_waiting_q == u_sched.rd_urgent_live);
      l_write_urgent : assert (u_props.wr_waiting_q == u_sched.wr_urgent_live);
      // The limit register of the design holds E, or its reset value in the first clock.
      l_extend_limit : assert (u_sched.extend_limit_q == u_props.extend_limit ||
                               u_sched.extend_limit_q == '0);
      l_extend_count : assert (u_sched.extend_count_q <= u_sched.extend_limit_q);
    end
  end

endmodule
