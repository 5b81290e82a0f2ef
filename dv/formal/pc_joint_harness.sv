// rsd_rq with its data buffers, rsd_sched and rsd_bank connected as in rsd_pc.
module pc_joint_harness #(
    parameter integer NUM_BANKS = 4,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer ROW_W = 1,
    parameter integer AGE_CAP = 602,
    parameter integer SERVICE = 602,  // S of the small timing set, see below
    parameter integer RD_LATENCY = 2,  // clocks from a RD to its data
    parameter integer AGE_W = 4,  // monitor ages of the bank props, past any sum of two limits
    parameter integer CAP_CHECK = 0  // also assert that no wait reaches the cap
) (
    input logic clk,
    input logic rst_n,

    // POLICY
    input logic [1:0] cfg_row_policy,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_high,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_low,
    input logic [8:0] cfg_idle_close,

    // CHUNKS FROM RSD_AXI
    input logic axi_rd_valid,
    input logic [5:0] axi_rd_bank,
    input logic [ROW_W-1:0] axi_rd_row,
    input logic [2:0] axi_rd_chunk,
    input logic [3:0] axi_rd_mask,
    input logic axi_wr_valid,
    input logic [5:0] axi_wr_bank,
    input logic [ROW_W-1:0] axi_wr_row,
    input logic [2:0] axi_wr_chunk,
    input logic [3:0] axi_wr_mask,

    // READ RELEASE
    input logic axi_free_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] axi_free_entry
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer COLS = RSD_CHUNK_COLS;

  // RESET
  // Reset is held in the first clock only.
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_q);
  end

  // TIMING SET
  // The small set of the bank proofs. With these registers, tREFI at its default of 3,120 slots and
  // QUEUE_DEPTH 4, the terms of S are P 3, O_R 6, O_W 8, L 4, C_R 9, C_W 11, U 3, R 256, H 11, F 48,
  // A 250 and I 390, and n = 2 gives S = 602. AGE_CAP must be at least SERVICE.
  localparam logic [8:0] T_RCD = 9'd3;
  localparam logic [8:0] T_RP = 9'd3;
  localparam logic [8:0] T_RAS = 9'd5;
  localparam logic [8:0] T_RC = 9'd8;
  localparam logic [8:0] T_RRDS = 9'd2;
  localparam logic [8:0] T_RRDL = 9'd3;
  localparam logic [8:0] T_FAW = 9'd7;
  localparam logic [8:0] T_CCDL = 9'd2;
  localparam logic [8:0] T_RTP = 9'd2;
  localparam logic [8:0] T_RD2WR = 9'd4;
  localparam logic [8:0] T_WR2RDS = 9'd3;
  localparam logic [8:0] T_WR2RDL = 9'd5;
  localparam logic [8:0] T_WR2PRE = 9'd6;
  localparam logic [8:0] T_RFCPB = 9'd9;
  localparam logic [8:0] T_RFCAB = 9'd12;
  localparam logic [8:0] T_RREFD = 9'd3;
  localparam logic [8:0] T_XS = 9'd13;
  localparam logic [8:0] T_CKESR = 9'd4;
  localparam logic [8:0] T_MRD = 9'd4;

  localparam logic [RSD_AGE_W-1:0] CAP = RSD_AGE_W'(AGE_CAP);
  localparam logic [RSD_AGE_W-1:0] URGENT_AGE = RSD_AGE_W'(AGE_CAP - SERVICE);

  // POLICY HELD
  logic [1:0] row_policy_q;
  logic [ENTRY_W:0] wr_high_q;
  logic [ENTRY_W:0] wr_low_q;
  logic [8:0] idle_close_q;

  always @(posedge clk) begin
    row_policy_q <= cfg_row_policy;
    wr_high_q <= cfg_wr_high;
    wr_low_q <= cfg_wr_low;
    idle_close_q <= cfg_idle_close;
  end

  always @(*) begin
    if (!first_q) begin
      assume (cfg_row_policy == row_policy_q && cfg_wr_high == wr_high_q);
      assume (cfg_wr_low == wr_low_q && cfg_idle_close == idle_close_q);
    end
  end

  // QUEUE STATE
  logic rq_rd_ready;
  logic [ENTRY_W-1:0] rq_rd_entry;
  logic rq_wr_ready;
  logic [QUEUE_DEPTH-1:0] rq_rd_done;
  logic rq_drain_grant;
  logic [RSD_AXI_DATA_W-1:0] rq_drain_data;
  logic rq_rmw_ready;
  logic [ENTRY_W-1:0] rq_rmw_rentry;
  logic [QUEUE_DEPTH-1:0] rq_rmw_done;
  logic [QUEUE_DEPTH-1:0] rq_wr_part;
  logic [QUEUE_DEPTH*COLS-1:0] rq_rd_pend;
  logic [QUEUE_DEPTH*COLS-1:0] rq_rd_issue;
  logic [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  logic [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  logic [QUEUE_DEPTH-1:0] rq_rd_hit;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  logic [QUEUE_DEPTH-1:0] rq_rd_urgent;
  logic [QUEUE_DEPTH*COLS-1:0] rq_wr_pend;
  logic [QUEUE_DEPTH*COLS-1:0] rq_wr_issue;
  logic [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  logic [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  logic [QUEUE_DEPTH-1:0] rq_wr_hit;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  logic [QUEUE_DEPTH-1:0] rq_wr_urgent;
  logic [COLS-1:0] rq_hold_pos;
  logic [SLOTS-1:0] rq_wdata_valid;
  logic [SLOTS*RSD_COL_DATA_W-1:0] rq_wdata;
  logic rq_quiet;
  logic rq_age_err;
  logic [2*COLS-1:0] rq_stat_forward;
  logic rq_stat_merge;

  // DATA BUFFERS
  logic rq_axi_wr_en;
  logic rq_axi_wr_new;
  logic [ENTRY_W-1:0] rq_axi_wr_entry;
  logic [COLS-1:0] rq_rmw_copy_mask;
  logic [SLOTS-1:0] rq_ret_valid;
  logic [SLOTS*ENTRY_W-1:0] rq_ret_entry;
  logic [SLOTS*RSD_POS_W-1:0] rq_ret_pos;
  logic [COLS-1:0] rq_copy_rbuf_wr_en;
  logic [COLS*ENTRY_W-1:0] rq_copy_rbuf_wr_addr;
  logic [COLS*RSD_COL_DATA_W-1:0] rq_copy_rbuf_wr_data;
  logic [COLS-1:0] rq_copy_wbuf_rd_en;
  logic [COLS*ENTRY_W-1:0] rq_copy_wbuf_rd_addr;
  logic rq_buf_fill_valid;
  logic [ENTRY_W-1:0] rq_buf_fill_wentry;
  logic [ENTRY_W-1:0] rq_buf_fill_rentry;
  logic [COLS-1:0] rq_buf_fill_mask;
  logic [COLS-1:0] rq_buf_rbuf_busy;
  logic [COLS-1:0] rq_buf_wbuf_busy;
  logic [COLS*RSD_COL_DATA_W-1:0] rq_buf_wbuf_data;
  logic rq_buf_wdata_owed;

  // BANK STATE
  logic [NUM_BANKS-1:0] bk_open;
  logic [NUM_BANKS*ROW_W-1:0] bk_row;
  logic [NUM_BANKS-1:0] bk_act_ok;
  logic [NUM_BANKS-1:0] bk_idle;
  logic [NUM_BANKS-1:0] bk_pre_ok;
  logic [NUM_BANKS-1:0] bk_refpb_ok;
  logic [SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  logic [SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  logic bk_prea_ok;
  logic bk_refab_ok;
  logic bk_mrs_ok;
  logic bk_sre_ok;
  logic bk_srx_ok;
  logic bk_in_sr;

  // PORT COMMANDS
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
  logic sc_ref_ack;
  logic sc_init_ack;

  // PHY READ DATA
  // Data of every RD returns a fixed number of clocks later, in the lanes of its slots.
  logic [RD_LATENCY*SLOTS-1:0] rd_line_q;
  logic [SLOTS-1:0] phy_rdata_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line_q <= '0;
    end else begin
      rd_line_q <= {rd_line_q[(RD_LATENCY-1)*SLOTS-1:0], sc_col_valid & ~sc_col_write};
    end
  end

  assign phy_rdata_valid = rd_line_q[(RD_LATENCY-1)*SLOTS+:SLOTS];

  // CHUNK RULES
  // Banks lie below NUM_BANKS, and every write column carries all its bytes, so that no RMW read is
  // needed and rsd_rmw can be left out. A read entry is released only once done, as rsd_axi does.
  always @(*) begin
    assume (axi_rd_bank < NUM_BANKS && axi_wr_bank < NUM_BANKS);
    assume (axi_rd_mask != 0 && axi_wr_mask != 0);
    if (axi_free_valid) begin
      assume (rq_rd_done[axi_free_entry]);
    end
  end

  rsd_rq #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_rq (
      .clk(clk),
      .rst_n(rst_n),
      .axi_rd_valid(axi_rd_valid),
      .axi_rd_bank(axi_rd_bank),
      .axi_rd_row(axi_rd_row),
      .axi_rd_chunk(axi_rd_chunk),
      .axi_rd_mask(axi_rd_mask),
      .rq_rd_ready(rq_rd_ready),
      .rq_rd_entry(rq_rd_entry),
      .axi_wr_valid(axi_wr_valid),
      .axi_wr_bank(axi_wr_bank),
      .axi_wr_row(axi_wr_row),
      .axi_wr_chunk(axi_wr_chunk),
      .axi_wr_mask(axi_wr_mask),
      .axi_wr_strb({RSD_AXI_STRB_W{1'b1}}),
      .rq_wr_ready(rq_wr_ready),
      .rq_rd_done(rq_rd_done),
      .axi_free_valid(axi_free_valid),
      .axi_free_entry(axi_free_entry),
      .rmw_alloc_valid(1'b0),
      .rmw_alloc_wentry({ENTRY_W{1'b0}}),
      .rq_rmw_ready(rq_rmw_ready),
      .rq_rmw_rentry(rq_rmw_rentry),
      .rq_rmw_done(rq_rmw_done),
      .rmw_copy_rentry({ENTRY_W{1'b0}}),
      .rq_wr_part(rq_wr_part),
      .cfg_rmw_reserve({(ENTRY_W + 1) {1'b0}}),
      .cfg_urgent_age(URGENT_AGE),
      .cfg_age_cap(CAP),
      .pc_age_hold(1'b0),
      .bk_open(bk_open),
      .bk_row(bk_row),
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
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .phy_rdata_valid(phy_rdata_valid),
      .rq_axi_wr_en(rq_axi_wr_en),
      .rq_axi_wr_new(rq_axi_wr_new),
      .rq_axi_wr_entry(rq_axi_wr_entry),
      .rq_rmw_copy_mask(rq_rmw_copy_mask),
      .rq_ret_valid(rq_ret_valid),
      .rq_ret_entry(rq_ret_entry),
      .rq_ret_pos(rq_ret_pos),
      .rq_copy_rbuf_wr_en(rq_copy_rbuf_wr_en),
      .rq_copy_rbuf_wr_addr(rq_copy_rbuf_wr_addr),
      .rq_copy_rbuf_wr_data(rq_copy_rbuf_wr_data),
      .rq_copy_wbuf_rd_en(rq_copy_wbuf_rd_en),
      .rq_copy_wbuf_rd_addr(rq_copy_wbuf_rd_addr),
      .rq_buf_fill_valid(rq_buf_fill_valid),
      .rq_buf_fill_wentry(rq_buf_fill_wentry),
      .rq_buf_fill_rentry(rq_buf_fill_rentry),
      .rq_buf_fill_mask(rq_buf_fill_mask),
      .rq_buf_rbuf_busy(rq_buf_rbuf_busy),
      .rq_buf_wbuf_busy(rq_buf_wbuf_busy),
      .rq_buf_wbuf_data(rq_buf_wbuf_data),
      .rq_buf_wdata_owed(rq_buf_wdata_owed),
      .rq_quiet(rq_quiet),
      .rq_age_err(rq_age_err),
      .rq_stat_forward(rq_stat_forward),
      .rq_stat_merge(rq_stat_merge)
  );

  rsd_rq_buf #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .axi_wr_en(rq_axi_wr_en),
      .axi_wr_new(rq_axi_wr_new),
      .axi_wr_entry(rq_axi_wr_entry),
      .axi_wr_strb({RSD_AXI_STRB_W{1'b1}}),
      .axi_wr_data({RSD_AXI_DATA_W{1'b0}}),
      .rmw_copy_valid(1'b0),
      .rmw_copy_rentry({ENTRY_W{1'b0}}),
      .rmw_copy_wentry({ENTRY_W{1'b0}}),
      .rmw_copy_mask(rq_rmw_copy_mask),
      .fill_valid(rq_buf_fill_valid),
      .fill_wentry(rq_buf_fill_wentry),
      .fill_rentry(rq_buf_fill_rentry),
      .fill_mask(rq_buf_fill_mask),
      .axi_drain_valid(1'b0),
      .axi_drain_entry({ENTRY_W{1'b0}}),
      .rq_drain_grant(rq_drain_grant),
      .rq_drain_data(rq_drain_data),
      .ret_valid(rq_ret_valid),
      .ret_entry(rq_ret_entry),
      .ret_pos(rq_ret_pos),
      .phy_rdata({SLOTS * RSD_COL_DATA_W{1'b0}}),
      .rbuf_busy(rq_buf_rbuf_busy),
      .copy_rbuf_wr_en(rq_copy_rbuf_wr_en),
      .copy_rbuf_wr_addr(rq_copy_rbuf_wr_addr),
      .copy_rbuf_wr_data(rq_copy_rbuf_wr_data),
      .copy_wbuf_rd_en(rq_copy_wbuf_rd_en),
      .copy_wbuf_rd_addr(rq_copy_wbuf_rd_addr),
      .wbuf_busy(rq_buf_wbuf_busy),
      .wbuf_data(rq_buf_wbuf_data),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .rq_wdata_valid(rq_wdata_valid),
      .rq_wdata(rq_wdata),
      .wdata_owed(rq_buf_wdata_owed)
  );

  rsd_bank #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(T_RCD),
      .cfg_t_rp(T_RP),
      .cfg_t_ras(T_RAS),
      .cfg_t_rc(T_RC),
      .cfg_t_rrds(T_RRDS),
      .cfg_t_rrdl(T_RRDL),
      .cfg_t_faw(T_FAW),
      .cfg_t_ccdl(T_CCDL),
      .cfg_t_rtp(T_RTP),
      .cfg_t_rd2wr(T_RD2WR),
      .cfg_t_wr2rds(T_WR2RDS),
      .cfg_t_wr2rdl(T_WR2RDL),
      .cfg_t_wr2pre(T_WR2PRE),
      .cfg_t_rfcpb(T_RFCPB),
      .cfg_t_rfcab(T_RFCAB),
      .cfg_t_rrefd(T_RREFD),
      .cfg_t_xs(T_XS),
      .cfg_t_ckesr(T_CKESR),
      .cfg_t_mrd(T_MRD),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .bk_in_sr(bk_in_sr)
  );

  // Refresh, initialization and the channel stop are held off.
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
      .cfg_t_rcd(T_RCD),
      .cfg_t_ccdl(T_CCDL),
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
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .ref_req_valid(1'b0),
      .ref_req_cmd(RSD_CMD_REFPB),
      .ref_req_bank({RSD_BANK_W{1'b0}}),
      .ref_req_forced(1'b0),
      .sc_ref_ack(sc_ref_ack),
      .init_stop(1'b0),
      .init_req_valid(1'b0),
      .init_req_cmd(RSD_CMD_MRS),
      .init_req_mr({RSD_MR_NUM_W{1'b0}}),
      .init_req_value({RSD_MR_VALUE_W{1'b0}}),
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

  // BANK MONITOR
  rsd_bank_formal_props #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W),
      .AGE_W(AGE_W),
      .CHECK_READY(0)
  ) u_bank_props (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(T_RCD),
      .cfg_t_rp(T_RP),
      .cfg_t_ras(T_RAS),
      .cfg_t_rc(T_RC),
      .cfg_t_rrds(T_RRDS),
      .cfg_t_rrdl(T_RRDL),
      .cfg_t_faw(T_FAW),
      .cfg_t_ccdl(T_CCDL),
      .cfg_t_rtp(T_RTP),
      .cfg_t_rd2wr(T_RD2WR),
      .cfg_t_wr2rds(T_WR2RDS),
      .cfg_t_wr2rdl(T_WR2RDL),
      .cfg_t_wr2pre(T_WR2PRE),
      .cfg_t_rfcpb(T_RFCPB),
      .cfg_t_rfcab(T_RFCAB),
      .cfg_t_rrefd(T_RREFD),
      .cfg_t_xs(T_XS),
      .cfg_t_ckesr(T_CKESR),
      .cfg_t_mrd(T_MRD),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_in_sr(bk_in_sr)
  );

  // SCHEDULER PROPERTIES
  rsd_sched_formal_props #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_mode_props (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(T_RCD),
      .cfg_t_ccdl(T_CCDL),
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

  rsd_sched_order_props #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_order_props (
      .clk(clk),
      .rst_n(rst_n),
      .rq_rd_issue(rq_rd_issue),
      .rq_rd_bank(rq_rd_bank),
      .rq_rd_row(rq_rd_row),
      .rq_rd_hit(rq_rd_hit),
      .rq_rd_older(rq_rd_older),
      .rq_rd_urgent(rq_rd_urgent),
      .rq_wr_issue(rq_wr_issue),
      .rq_wr_bank(rq_wr_bank),
      .rq_wr_row(rq_wr_row),
      .rq_wr_hit(rq_wr_hit),
      .rq_wr_older(rq_wr_older),
      .rq_wr_urgent(rq_wr_urgent),
      .rq_hold_pos(rq_hold_pos),
      .bk_open(bk_open),
      .bk_idle(bk_idle),
      .bk_act_ok(bk_act_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .ref_req_valid(1'b0),
      .ref_req_forced(1'b0),
      .init_stop(1'b0),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .sc_write_mode(sc_write_mode)
  );

  // QUEUE AGAINST BANK STATE
  rsd_rq_bank_props #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_rq_props (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(u_rq.rd_valid),
      .rq_rd_bank(rq_rd_bank),
      .rq_rd_row(rq_rd_row),
      .rq_rd_hit(rq_rd_hit),
      .rq_rd_older(rq_rd_older),
      .wr_valid(u_rq.wr_valid),
      .rq_wr_bank(rq_wr_bank),
      .rq_wr_row(rq_wr_row),
      .rq_wr_hit(rq_wr_hit),
      .rq_wr_older(rq_wr_older),
      .bk_open(bk_open),
      .bk_row(bk_row)
  );

  // The registered copy of the open rows in the property module is the row state of rsd_bank.
  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_seen_lemma
      always @(posedge clk) begin
        if (rst_n) begin
          l_seen_open : assert (u_rq_props.open_q[b] == u_bank.g_bank[b].u_entry.open_q);
          l_seen_row : assert (u_rq_props.row_q[b*ROW_W+:ROW_W] == u_bank.g_bank[b].u_entry.row_q);
        end
      end
    end
  endgenerate

  // BANK TIMER LEMMAS
  // The lemmas of the bank proofs, so that the monitor holds in an induction step.
  typedef logic [11:0] sum_t;

  function automatic logic covers(input logic [9:0] count, input logic [AGE_W-1:0] age,
                                  input sum_t need);
    covers = sum_t'(count) + sum_t'(age) >= need;
  endfunction

  logic [NUM_BANKS-1:0] refpb_last_onehot0;
  assign refpb_last_onehot0 = u_bank.refpb_last_q & (u_bank.refpb_last_q - 1'b1);

  always @(posedge clk) begin
    if (rst_n) begin
      l_in_sr : assert (u_bank.in_sr_q == u_bank_props.in_sr_q);
      l_block_rfcab : assert (covers(u_bank.u_block_timer.count_q, u_bank_props.age_refab_q,
                                     u_bank_props.need_rfcab));
      l_block_mrd : assert (covers(u_bank.u_block_timer.count_q, u_bank_props.age_mrs_q,
                                   u_bank_props.need_mrd));
      l_block_xs : assert (covers(u_bank.u_block_timer.count_q, u_bank_props.age_srx_q,
                                  u_bank_props.need_xs));
      l_ckesr : assert (covers(u_bank.u_ckesr_timer.count_q, u_bank_props.age_sre_q,
                               u_bank_props.need_ckesr));
      l_rrds : assert (covers(u_bank.u_rrds_timer.count_q, u_bank_props.age_act_any_q,
                              u_bank_props.need_rrds));
      l_rtw : assert (covers(u_bank.u_rtw_timer.count_q, u_bank_props.age_rd_any_q,
                             u_bank_props.need_rd2wr));
      l_wtrs : assert (covers(u_bank.u_wtrs_timer.count_q, u_bank_props.age_wr_any_q,
                              u_bank_props.need_wr2rds));
      // The reset value of the limits, never early, lasts one clock.
      l_limit : assert (u_bank.limit_q == u_bank.limit_next || u_bank.limit_q == '1);
      l_refpb_last : assert (refpb_last_onehot0 == '0);
    end
  end

  genvar f, g;
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_faw_lemma
      always @(posedge clk) begin
        if (rst_n) begin
          l_faw : assert (covers(u_bank.faw_q[f], u_bank_props.faw_q[f], u_bank_props.need_faw));
        end
      end
    end

    for (g = 0; g < (1 << RSD_BG_W); g = g + 1) begin : g_bg_lemma
      always @(posedge clk) begin
        if (rst_n) begin
          l_ccdl : assert (covers(u_bank.g_bg[g].u_col_timer.count_q, u_bank_props.age_col_bg_q[g],
                                  u_bank_props.need_ccdl));
          l_wtrl : assert (covers(u_bank.g_bg[g].u_wtr_timer.count_q, u_bank_props.age_wr_bg_q[g],
                                  u_bank_props.need_wr2rdl));
          l_rrdl : assert (covers(u_bank.g_bg[g].u_rrd_timer.count_q, u_bank_props.age_act_bg_q[g],
                                  u_bank_props.need_rrdl));
        end
      end
    end

    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank_lemma
      always @(posedge clk) begin
        if (rst_n) begin
          l_open : assert (u_bank.g_bank[b].u_entry.open_q == u_bank_props.open_q[b]);
          l_row : assert (!u_bank_props.open_q[b] ||
                          u_bank.g_bank[b].u_entry.row_q == u_bank_props.row_q[b]);
          l_rrefd : assert (covers(u_bank.u_rrefd_timer.count_q, u_bank_props.age_refpb_q[b],
                                   u_bank_props.need_rrefd));
          l_rrefd_last : assert (u_bank.refpb_last_q[b] || !u_bank_props.refpb_recent[b]);
          l_pre_ras : assert (covers(u_bank.g_bank[b].u_entry.u_pre_timer.count_q,
                                     u_bank_props.age_act_q[b], u_bank_props.need_ras));
          l_pre_rtp : assert (covers(u_bank.g_bank[b].u_entry.u_pre_timer.count_q,
                                     u_bank_props.age_rd_q[b], u_bank_props.need_rtp));
          l_pre_wr : assert (covers(u_bank.g_bank[b].u_entry.u_pre_timer.count_q,
                                    u_bank_props.age_wr_q[b], u_bank_props.need_wr2pre));
          l_act_rc : assert (covers(u_bank.g_bank[b].u_entry.u_act_timer.count_q,
                                    u_bank_props.age_act_q[b], u_bank_props.need_act_done));
          l_act_rp : assert (covers(u_bank.g_bank[b].u_entry.u_act_timer.count_q,
                                    u_bank_props.age_pre_q[b], u_bank_props.need_rp));
          l_act_rfcpb : assert (covers(u_bank.g_bank[b].u_entry.u_act_timer.count_q,
                                       u_bank_props.age_refpb_q[b], u_bank_props.need_rfcpb));
          l_refresh : assert (u_bank.g_bank[b].u_entry.refresh_q || !u_bank_props.refpb_busy[b]);
          l_act_rd : assert (covers(u_bank.g_bank[b].u_entry.u_act_timer.count_q,
                                    u_bank_props.age_rd_q[b], u_bank_props.need_rd_done));
          l_act_wr : assert (covers(u_bank.g_bank[b].u_entry.u_act_timer.count_q,
                                    u_bank_props.age_wr_q[b], u_bank_props.need_wr_done));
          l_rcd : assert (covers(u_bank.g_bank[b].u_entry.u_rcd_timer.count_q,
                                 u_bank_props.age_act_q[b], u_bank_props.need_rcd));
        end
      end
    end
  endgenerate

  // AGE BOUND
  generate
    if (CAP_CHECK != 0) begin : g_cap
      always @(posedge clk) begin
        if (rst_n) begin
          a_age_cap : assert (!rq_age_err);
        end
      end
    end
  endgenerate

endmodule
