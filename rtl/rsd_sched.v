// Per-PC three-stage command scheduler and PHY command registers.
module rsd_sched #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    cfg_row_policy,
    cfg_wr_high,
    cfg_wr_low,
    cfg_idle_close,
    rq_rd_pend,
    rq_rd_issue,
    rq_rd_bank,
    rq_rd_row,
    rq_rd_chunk,
    rq_rd_hit,
    rq_rd_older,
    rq_rd_urgent,
    rq_rd_rmw,
    rq_wr_pend,
    rq_wr_issue,
    rq_wr_bank,
    rq_wr_row,
    rq_wr_chunk,
    rq_wr_hit,
    rq_wr_older,
    rq_wr_urgent,
    rq_hold_pos,
    bk_open,
    bk_act_ok,
    bk_idle,
    bk_pre_ok,
    bk_refpb_ok,
    bk_rd_ok,
    bk_wr_ok,
    bk_prea_ok,
    bk_refab_ok,
    bk_mrs_ok,
    bk_sre_ok,
    bk_srx_ok,
    ref_req_valid,
    ref_req_cmd,
    ref_req_bank,
    ref_req_forced,
    sc_ref_ack,
    init_stop,
    init_req_valid,
    init_req_cmd,
    init_req_mr,
    init_req_value,
    sc_init_ack,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_row_mr,
    sc_row_value,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    sc_col_col,
    sc_col_entry,
    sc_col_pos,
    sc_write_mode,
    sc_stat_turnaround,
    sc_stat_row_hit
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // POLICY
  input wire [RSD_POLICY_W-1:0] cfg_row_policy;
  input wire [ENTRY_W:0] cfg_wr_high;  // write-drain watermarks in entries
  input wire [ENTRY_W:0] cfg_wr_low;
  input wire [RSD_TIMER_W-1:0] cfg_idle_close;  // clocks before an idle row closes, 0 disables

  // ENTRY STATE FROM RSD_RQ
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  input wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  input wire [QUEUE_DEPTH-1:0] rq_rd_rmw;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  input wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  input wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;

  // BANK STATE AND LEGALITY FROM RSD_BANK
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS-1:0] bk_act_ok;
  input wire [NUM_BANKS-1:0] bk_idle;
  input wire [NUM_BANKS-1:0] bk_pre_ok;
  input wire [NUM_BANKS-1:0] bk_refpb_ok;
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  input wire bk_prea_ok;
  input wire bk_refab_ok;
  input wire bk_mrs_ok;
  input wire bk_sre_ok;
  input wire bk_srx_ok;

  // REFRESH REQUESTS
  input wire ref_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;  // PRE, REFPB, PREA, REFAB, SRE or SRX
  input wire [RSD_BANK_W-1:0] ref_req_bank;
  input wire ref_req_forced;
  output wire sc_ref_ack;  // the request is on the port this clock

  // INITIALIZATION AND CHANNEL STOP
  input wire init_stop;
  input wire init_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] init_req_cmd;  // MRS, PREA or REFAB
  input wire [RSD_MR_NUM_W-1:0] init_req_mr;
  input wire [RSD_MR_VALUE_W-1:0] init_req_value;
  output wire sc_init_ack;

  // PHY ROW SLOT
  output wire sc_row_valid;
  output wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  output wire [RSD_BANK_W-1:0] sc_row_bank;
  output wire [ROW_W-1:0] sc_row_row;
  output wire [RSD_MR_NUM_W-1:0] sc_row_mr;
  output wire [RSD_MR_VALUE_W-1:0] sc_row_value;

  // PHY COLUMN SLOTS AND THEIR QUEUE TAGS
  output wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  output wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  output wire [RSD_NUM_SLOTS*RSD_COL_W-1:0] sc_col_col;
  output wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  output wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;

  // STATUS
  output wire sc_write_mode;
  output wire sc_stat_turnaround;
  output wire [RSD_NUM_SLOTS-1:0] sc_stat_row_hit;

  // LOCAL SIZES
  localparam integer NUM_CODES = 1 << RSD_BANK_W;
  localparam integer NUM_GROUPS = 1 << RSD_BG_W;
  localparam integer NUM_RANKS = 2;  // first and second candidate of a bank group
  localparam integer NUM_CANDS = NUM_GROUPS * NUM_RANKS;
  localparam integer NUM_ROW_CANDS = 4;  // one per bank group
  localparam integer HISTORY = 3;  // clocks a granted column can still show as pending
  localparam integer COUNT_W = ENTRY_W + 1;
  localparam integer MODE_DWELL_W = 5;  // 31 clocks per direction when both have urgent entries
  localparam integer GROUP_W = RSD_BG_W;

  // BANK FLAGS OVER ALL BANK CODES
  wire [RSD_NUM_SLOTS*NUM_CODES-1:0] rd_ok_pad;
  wire [RSD_NUM_SLOTS*NUM_CODES-1:0] wr_ok_pad;

  genvar slot;
  generate
    for (slot = 0; slot < RSD_NUM_SLOTS; slot = slot + 1) begin : g_slot_pad
      assign rd_ok_pad[slot*NUM_CODES+:NUM_CODES] = {
        {(NUM_CODES - NUM_BANKS) {1'b0}}, bk_rd_ok[slot*NUM_BANKS+:NUM_BANKS]
      };
      assign wr_ok_pad[slot*NUM_CODES+:NUM_CODES] = {
        {(NUM_CODES - NUM_BANKS) {1'b0}}, bk_wr_ok[slot*NUM_BANKS+:NUM_BANKS]
      };
    end
  endgenerate

  // Columns on the port
  // Stage 1 clears the columns on the port from the issuable bits it registers,
  // which takes one clock off the time a finished entry still shows as a
  // candidate. Stage 3 still skips the grants of the last three clocks.
  reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] port_rd_mask;
  reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] port_wr_mask;
  integer port_slot;

  always @* begin
    port_rd_mask = {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
    port_wr_mask = {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
    for (port_slot = 0; port_slot < RSD_NUM_SLOTS; port_slot = port_slot + 1) begin
      if (sc_col_valid[port_slot]) begin
        if (sc_col_write[port_slot]) begin
          port_wr_mask[{
            sc_col_entry[port_slot*ENTRY_W+:ENTRY_W], sc_col_pos[port_slot*RSD_POS_W+:RSD_POS_W]
          }] = 1'b1;
        end else begin
          port_rd_mask[{
            sc_col_entry[port_slot*ENTRY_W+:ENTRY_W], sc_col_pos[port_slot*RSD_POS_W+:RSD_POS_W]
          }] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // STAGE 1
  // ==========================================================================

  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_issue_s1;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rd_bank_s1;
  wire [QUEUE_DEPTH*ROW_W-1:0] rd_row_s1;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rd_chunk_s1;
  wire [QUEUE_DEPTH-1:0] rd_hit_s1;
  wire [QUEUE_DEPTH-1:0] rd_urgent_s1;
  wire [QUEUE_DEPTH-1:0] rd_act_s1;
  wire [QUEUE_DEPTH-1:0] rd_pre_s1;
  wire [QUEUE_DEPTH-1:0] rd_alive_s1;
  wire [QUEUE_DEPTH-1:0] rd_keep_s1;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rd_ahead_s1;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_issue_s1;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] wr_bank_s1;
  wire [QUEUE_DEPTH*ROW_W-1:0] wr_row_s1;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] wr_chunk_s1;
  wire [QUEUE_DEPTH-1:0] wr_hit_s1;
  wire [QUEUE_DEPTH-1:0] wr_urgent_s1;
  wire [QUEUE_DEPTH-1:0] wr_act_s1;
  wire [QUEUE_DEPTH-1:0] wr_pre_s1;
  wire [QUEUE_DEPTH-1:0] wr_alive_s1;
  wire [QUEUE_DEPTH-1:0] wr_keep_s1;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] wr_ahead_s1;
  wire idle_valid_s1;
  wire [RSD_BANK_W-1:0] idle_bank_s1;

  wire urgent_row_s1;
  reg write_mode_q;

  rsd_sched_state #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_idle_close(cfg_idle_close),
      .write_mode(write_mode_q),
      .rq_rd_pend(rq_rd_pend),
      .rq_rd_issue(rq_rd_issue),
      .rq_rd_bank(rq_rd_bank),
      .rq_rd_row(rq_rd_row),
      .rq_rd_chunk(rq_rd_chunk),
      .rq_rd_hit(rq_rd_hit),
      .rq_rd_older(rq_rd_older),
      .rq_rd_urgent(rq_rd_urgent),
      .rq_rd_rmw(rq_rd_rmw),
      .rq_wr_pend(rq_wr_pend),
      .rq_wr_issue(rq_wr_issue),
      .rq_wr_bank(rq_wr_bank),
      .rq_wr_row(rq_wr_row),
      .rq_wr_chunk(rq_wr_chunk),
      .rq_wr_hit(rq_wr_hit),
      .rq_wr_older(rq_wr_older),
      .rq_wr_urgent(rq_wr_urgent),
      .bk_open(bk_open),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .sc_col_valid(sc_col_valid),
      .sc_col_bank(sc_col_bank),
      .port_rd_mask(port_rd_mask),
      .port_wr_mask(port_wr_mask),
      .rd_issue_s1(rd_issue_s1),
      .rd_bank_s1(rd_bank_s1),
      .rd_row_s1(rd_row_s1),
      .rd_chunk_s1(rd_chunk_s1),
      .rd_hit_s1(rd_hit_s1),
      .rd_urgent_s1(rd_urgent_s1),
      .rd_act_s1(rd_act_s1),
      .rd_pre_s1(rd_pre_s1),
      .rd_alive_s1(rd_alive_s1),
      .rd_keep_s1(rd_keep_s1),
      .rd_ahead_s1(rd_ahead_s1),
      .wr_issue_s1(wr_issue_s1),
      .wr_bank_s1(wr_bank_s1),
      .wr_row_s1(wr_row_s1),
      .wr_chunk_s1(wr_chunk_s1),
      .wr_hit_s1(wr_hit_s1),
      .wr_urgent_s1(wr_urgent_s1),
      .wr_act_s1(wr_act_s1),
      .wr_pre_s1(wr_pre_s1),
      .wr_alive_s1(wr_alive_s1),
      .wr_keep_s1(wr_keep_s1),
      .wr_ahead_s1(wr_ahead_s1),
      .idle_valid_s1(idle_valid_s1),
      .idle_bank_s1(idle_bank_s1),
      .urgent_row_s1(urgent_row_s1)
  );

  // ==========================================================================
  // STAGE 2
  // ==========================================================================

  // Read/write mode
  reg [MODE_DWELL_W-1:0] mode_dwell_q;  // clocks since the last switch, saturating
  wire [COUNT_W-1:0] wr_issue_count;
  genvar gentry;
  wire [QUEUE_DEPTH-1:0] rd_issue_any_s1;
  wire [QUEUE_DEPTH-1:0] wr_issue_any_s1;

  generate
    for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_issue_any_s1
      assign rd_issue_any_s1[gentry] = |rd_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign wr_issue_any_s1[gentry] = |wr_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
    end
  endgenerate

  rsd_sched_count #(
      .WIDTH  (QUEUE_DEPTH),
      .COUNT_W(COUNT_W)
  ) u_wr_count (
      .bits (wr_issue_any_s1),
      .count(wr_issue_count)
  );

  wire rd_live;
  wire wr_live;
  wire rd_urgent_live;
  wire wr_urgent_live;
  wire dwell_done;
  wire urgent_pulls_read;
  wire urgent_pulls_write;
  wire to_write;
  wire to_read;

  assign rd_live = |rd_alive_s1;
  assign wr_live = |wr_alive_s1;
  // Urgent entries hold the mode against the watermarks. With urgent entries in
  // both directions the mode alternates after a dwell, because an overloaded PC
  // would otherwise starve the direction it is not in.
  assign rd_urgent_live = |(rd_issue_any_s1 & rd_urgent_s1);
  assign wr_urgent_live = |(wr_issue_any_s1 & wr_urgent_s1);
  assign dwell_done = &mode_dwell_q;
  assign urgent_pulls_read = rd_urgent_live & (~wr_urgent_live | (write_mode_q & dwell_done));
  assign urgent_pulls_write = wr_urgent_live & (~rd_urgent_live | (~write_mode_q & dwell_done));
  assign to_write = ~write_mode_q & (urgent_pulls_write |
      (~rd_urgent_live & wr_live & ((wr_issue_count >= cfg_wr_high) | ~rd_live)));
  assign to_read = write_mode_q & (urgent_pulls_read |
      (~wr_urgent_live & rd_live & ((wr_issue_count <= cfg_wr_low) | ~wr_live)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_q <= 1'b0;
      mode_dwell_q <= {MODE_DWELL_W{1'b0}};
    end else begin
      write_mode_q <= (write_mode_q | to_write) & ~to_read;
      if (to_write || to_read) begin
        mode_dwell_q <= {MODE_DWELL_W{1'b0}};
      end else if (!dwell_done) begin
        mode_dwell_q <= mode_dwell_q + 1'b1;
      end
    end
  end

  // Candidate picks
  wire [NUM_CANDS-1:0] cand_valid_s2;
  wire cand_write_s2;
  wire [NUM_CANDS*ENTRY_W-1:0] cand_entry_s2;
  wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask_s2;
  wire [NUM_CANDS*RSD_BANK_W-1:0] cand_bank_s2;
  wire [NUM_CANDS*RSD_CHUNK_W-1:0] cand_chunk_s2;
  wire [NUM_CANDS-1:0] cand_urgent_s2;
  wire [NUM_CANDS-1:0] cand_keep_s2;
  wire [NUM_ROW_CANDS-1:0] row_valid_s2;
  wire [NUM_ROW_CANDS-1:0] row_act_s2;
  wire [NUM_ROW_CANDS*RSD_BANK_W-1:0] row_bank_s2;
  wire [NUM_ROW_CANDS*ROW_W-1:0] row_row_s2;
  wire [NUM_ROW_CANDS-1:0] row_urgent_s2;
  wire idle_valid_s2;
  wire [RSD_BANK_W-1:0] idle_bank_s2;

  rsd_sched_pick #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .write_mode(write_mode_q),
      .rd_issue_s1(rd_issue_s1),
      .rd_bank_s1(rd_bank_s1),
      .rd_row_s1(rd_row_s1),
      .rd_chunk_s1(rd_chunk_s1),
      .rd_hit_s1(rd_hit_s1),
      .rd_urgent_s1(rd_urgent_s1),
      .rd_act_s1(rd_act_s1),
      .rd_pre_s1(rd_pre_s1),
      .rd_keep_s1(rd_keep_s1),
      .rd_ahead_s1(rd_ahead_s1),
      .wr_issue_s1(wr_issue_s1),
      .wr_bank_s1(wr_bank_s1),
      .wr_row_s1(wr_row_s1),
      .wr_chunk_s1(wr_chunk_s1),
      .wr_hit_s1(wr_hit_s1),
      .wr_urgent_s1(wr_urgent_s1),
      .wr_act_s1(wr_act_s1),
      .wr_pre_s1(wr_pre_s1),
      .wr_keep_s1(wr_keep_s1),
      .wr_ahead_s1(wr_ahead_s1),
      .idle_valid_s1(idle_valid_s1),
      .idle_bank_s1(idle_bank_s1),
      .cand_valid_s2(cand_valid_s2),
      .cand_write_s2(cand_write_s2),
      .cand_entry_s2(cand_entry_s2),
      .cand_mask_s2(cand_mask_s2),
      .cand_bank_s2(cand_bank_s2),
      .cand_chunk_s2(cand_chunk_s2),
      .cand_urgent_s2(cand_urgent_s2),
      .cand_keep_s2(cand_keep_s2),
      .row_valid_s2(row_valid_s2),
      .row_act_s2(row_act_s2),
      .row_bank_s2(row_bank_s2),
      .row_row_s2(row_row_s2),
      .row_urgent_s2(row_urgent_s2),
      .idle_valid_s2(idle_valid_s2),
      .idle_bank_s2(idle_bank_s2)
  );

  // ==========================================================================
  // STAGE 3
  // ==========================================================================

  // Grant history, entry 0 is on the port
  reg [HISTORY*RSD_NUM_SLOTS-1:0] grant_valid_q;
  reg [HISTORY*RSD_NUM_SLOTS-1:0] grant_write_q;
  reg [HISTORY*RSD_NUM_SLOTS*ENTRY_W-1:0] grant_entry_q;
  reg [HISTORY*RSD_NUM_SLOTS*RSD_POS_W-1:0] grant_pos_q;

  // Column slot port fields
  reg [RSD_NUM_SLOTS*RSD_BANK_W-1:0] col_bank_q;
  reg [RSD_NUM_SLOTS*RSD_COL_W-1:0] col_col_q;
  reg [RSD_NUM_SLOTS-1:0] col_ap_q;

  // Row slot
  wire row_next_banked;
  wire row_next_all;
  wire [RSD_BANK_W-1:0] row_next_bank;
  wire col_hold_all;
  wire col_hold_bank;

  rsd_sched_row #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .init_stop(init_stop),
      .ref_req_valid(ref_req_valid),
      .ref_req_cmd(ref_req_cmd),
      .ref_req_bank(ref_req_bank),
      .ref_req_forced(ref_req_forced),
      .init_req_valid(init_req_valid),
      .init_req_cmd(init_req_cmd),
      .init_req_mr(init_req_mr),
      .init_req_value(init_req_value),
      .urgent_row_s1(urgent_row_s1),
      .bk_open(bk_open),
      .bk_act_ok(bk_act_ok),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .row_valid_s2(row_valid_s2),
      .row_act_s2(row_act_s2),
      .row_bank_s2(row_bank_s2),
      .row_row_s2(row_row_s2),
      .row_urgent_s2(row_urgent_s2),
      .idle_valid_s2(idle_valid_s2),
      .idle_bank_s2(idle_bank_s2),
      .row_next_banked(row_next_banked),
      .row_next_all(row_next_all),
      .row_next_bank(row_next_bank),
      .col_hold_all(col_hold_all),
      .col_hold_bank(col_hold_bank),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_row_mr(sc_row_mr),
      .sc_row_value(sc_row_value),
      .sc_ref_ack(sc_ref_ack),
      .sc_init_ack(sc_init_ack)
  );

  // Stale grant masks and slot legality per candidate
  // Stage 2 sees the queue three clocks late, so a column granted in any of the
  // last three clocks is masked, or a WR would issue twice.
  reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_live_mask;
  reg [NUM_CANDS-1:0] cand_common_ok;
  reg [NUM_CANDS*RSD_NUM_SLOTS-1:0] cand_slot_ok;  // [cand*RSD_NUM_SLOTS+slot]
  reg [ENTRY_W-1:0] cand_entry;
  reg [RSD_BANK_W-1:0] cand_bank;
  reg [RSD_CHUNK_COLS-1:0] stale_mask;
  integer cand;
  integer past;
  integer slot_index;

  always @* begin
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin
      cand_entry = cand_entry_s2[cand*ENTRY_W+:ENTRY_W];
      cand_bank  = cand_bank_s2[cand*RSD_BANK_W+:RSD_BANK_W];
      stale_mask = {RSD_CHUNK_COLS{1'b0}};
      for (past = 0; past < HISTORY * RSD_NUM_SLOTS; past = past + 1) begin
        if (grant_valid_q[past] && (grant_write_q[past] == cand_write_s2) &&
            (grant_entry_q[past*ENTRY_W+:ENTRY_W] == cand_entry)) begin
          stale_mask[grant_pos_q[past*RSD_POS_W+:RSD_POS_W]] = 1'b1;
        end
      end
      cand_live_mask[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          cand_mask_s2[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] & ~stale_mask & ~rq_hold_pos;
      cand_common_ok[cand] = cand_valid_s2[cand] & ~init_stop & ~row_next_all &
          ~(row_next_banked & (row_next_bank == cand_bank)) & ~col_hold_all &
          ~(col_hold_bank & (cand_bank == ref_req_bank)) &
          (|cand_live_mask[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]);
      for (slot_index = 0; slot_index < RSD_NUM_SLOTS; slot_index = slot_index + 1) begin
        cand_slot_ok[cand*RSD_NUM_SLOTS+slot_index] = cand_common_ok[cand] & (cand_write_s2 ?
            wr_ok_pad[{slot_index[0], cand_bank}] : rd_ok_pad[{slot_index[0], cand_bank}]);
      end
    end
  end

  // Slot 0 choice
  // A group's first candidate is used unless it fails the recheck. Urgent groups
  // go first, then the group slot 0 served last clock, then round robin.
  reg [GROUP_W-1:0] group_rr_q;
  reg [RSD_NUM_SLOTS-1:0] slot_kept_q;  // slot served a group last clock
  reg [RSD_NUM_SLOTS*GROUP_W-1:0] slot_group_q;
  reg [NUM_GROUPS-1:0] group_ok0;
  reg [NUM_GROUPS-1:0] group_rank0;
  reg [NUM_GROUPS-1:0] group_urgent0;
  reg [NUM_GROUPS-1:0] pool0;
  reg [GROUP_W-1:0] group_try;
  reg found0;
  reg [GROUP_W-1:0] group0;
  reg [RSD_CHUNK_COLS-1:0] mask0;
  reg [RSD_POS_W-1:0] pos0;
  integer offset;
  integer pick0;
  integer pos_index;

  always @* begin
    for (offset = 0; offset < NUM_GROUPS; offset = offset + 1) begin
      group_rank0[offset] = ~cand_slot_ok[(offset*NUM_RANKS)*RSD_NUM_SLOTS];
      group_ok0[offset] = cand_slot_ok[(offset*NUM_RANKS)*RSD_NUM_SLOTS] |
          cand_slot_ok[(offset*NUM_RANKS+1)*RSD_NUM_SLOTS];
      group_urgent0[offset] = group_ok0[offset] &
          cand_urgent_s2[(offset*NUM_RANKS+group_rank0[offset])];
    end
    pool0  = (|group_urgent0) ? group_urgent0 : group_ok0;
    found0 = 1'b0;
    group0 = {GROUP_W{1'b0}};
    if (slot_kept_q[0] && pool0[slot_group_q[GROUP_W-1:0]]) begin
      found0 = 1'b1;
      group0 = slot_group_q[GROUP_W-1:0];
    end
    for (offset = 0; offset < NUM_GROUPS; offset = offset + 1) begin
      group_try = group_rr_q + offset[GROUP_W-1:0];
      if (!found0 && pool0[group_try]) begin
        found0 = 1'b1;
        group0 = group_try;
      end
    end
    pick0 = group0 * NUM_RANKS + group_rank0[group0];
    mask0 = cand_live_mask[pick0*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
    pos0  = {RSD_POS_W{1'b0}};
    for (pos_index = RSD_CHUNK_COLS - 1; pos_index >= 0; pos_index = pos_index - 1) begin
      if (mask0[pos_index]) begin
        pos0 = pos_index[RSD_POS_W-1:0];
      end
    end
  end

  // Slot 1 choice
  // Slot 1 takes another bank group at another column position, preferring the
  // group it served last clock.
  reg [NUM_CANDS-1:0] cand_ok1;
  reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask1;
  reg [NUM_GROUPS-1:0] group_ok1;
  reg [NUM_GROUPS-1:0] group_rank1;
  reg [NUM_GROUPS-1:0] group_urgent1;
  reg [NUM_GROUPS-1:0] pool1;
  reg [GROUP_W-1:0] group_try1;
  reg found1;
  reg [GROUP_W-1:0] group1;
  reg [RSD_CHUNK_COLS-1:0] mask1;
  reg [RSD_POS_W-1:0] pos1;
  integer pick1;
  integer cand1;
  integer offset1;
  integer pos_index1;

  always @* begin
    for (cand1 = 0; cand1 < NUM_CANDS; cand1 = cand1 + 1) begin
      cand_mask1[cand1*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          cand_live_mask[cand1*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
          ~({{(RSD_CHUNK_COLS - 1) {1'b0}}, found0} << pos0);
      cand_ok1[cand1] = cand_slot_ok[cand1*RSD_NUM_SLOTS+1] &
          (|cand_mask1[cand1*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]) &
          ~(found0 && (cand1[GROUP_W:1] == group0));
    end
    for (offset1 = 0; offset1 < NUM_GROUPS; offset1 = offset1 + 1) begin
      group_rank1[offset1] = ~cand_ok1[offset1*NUM_RANKS];
      group_ok1[offset1] = cand_ok1[offset1*NUM_RANKS] | cand_ok1[offset1*NUM_RANKS+1];
      group_urgent1[offset1] = group_ok1[offset1] &
          cand_urgent_s2[(offset1*NUM_RANKS+group_rank1[offset1])];
    end
    pool1  = (|group_urgent1) ? group_urgent1 : group_ok1;
    found1 = 1'b0;
    group1 = {GROUP_W{1'b0}};
    if (slot_kept_q[1] && pool1[slot_group_q[GROUP_W+:GROUP_W]]) begin
      found1 = 1'b1;
      group1 = slot_group_q[GROUP_W+:GROUP_W];
    end
    for (offset1 = 0; offset1 < NUM_GROUPS; offset1 = offset1 + 1) begin
      group_try1 = group_rr_q + offset1[GROUP_W-1:0];
      if (!found1 && pool1[group_try1]) begin
        found1 = 1'b1;
        group1 = group_try1;
      end
    end
    pick1 = group1 * NUM_RANKS + group_rank1[group1];
    mask1 = cand_mask1[pick1*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
    pos1  = {RSD_POS_W{1'b0}};
    for (pos_index1 = RSD_CHUNK_COLS - 1; pos_index1 >= 0; pos_index1 = pos_index1 - 1) begin
      if (mask1[pos_index1]) begin
        pos1 = pos_index1[RSD_POS_W-1:0];
      end
    end
  end

  // Row-close policy
  // Adaptive keeps the row open while the granted entry has another live column
  // or another queued entry hits the row. A row that has served two entries at
  // once is taken for a sequential stream and stays open until its last chunk,
  // because the next chunk of a stream is often not queued yet when the one
  // before it finishes. A bank whose last row was streamed to its last chunk
  // keeps its next row open from the first chunk, because a stream that finds
  // one chunk alone in the queue would otherwise pay an ACT and tRCD for every
  // chunk. A PRE to the bank drops that hint. The idle timer or a conflict
  // closes the row otherwise.
  reg [NUM_CODES-1:0] bank_local_q;  // the open row has had two entries hitting it
  reg [NUM_CODES-1:0] bank_walk_q;  // the last row was streamed to its last chunk
  reg [NUM_CANDS-1:0] cand_streamed;  // the candidate's bank streams its rows
  reg [NUM_CANDS-1:0] cand_last;  // the candidate is the last chunk of its row
  reg [NUM_CANDS-1:0] cand_stream;
  reg [RSD_NUM_SLOTS-1:0] grant_ap;
  reg [RSD_NUM_SLOTS-1:0] grant_keep;
  reg [RSD_NUM_SLOTS-1:0] grant_more;
  reg [RSD_NUM_SLOTS-1:0] grant_stream;
  integer cand_index;

  always @* begin
    for (cand_index = 0; cand_index < NUM_CANDS; cand_index = cand_index + 1) begin
      cand_streamed[cand_index] = bank_local_q[cand_bank_s2[cand_index*RSD_BANK_W+:RSD_BANK_W]] |
          bank_walk_q[cand_bank_s2[cand_index*RSD_BANK_W+:RSD_BANK_W]];
      cand_last[cand_index] = &cand_chunk_s2[cand_index*RSD_CHUNK_W+:RSD_CHUNK_W];
      cand_stream[cand_index] = cand_streamed[cand_index] & ~cand_last[cand_index];
    end
    grant_keep[0]   = cand_keep_s2[pick0];
    grant_keep[1]   = cand_keep_s2[pick1];
    grant_stream[0] = cand_stream[pick0];
    grant_stream[1] = cand_stream[pick1];
    grant_more[0]   = |(mask0 & ~({{(RSD_CHUNK_COLS - 1) {1'b0}}, 1'b1} << pos0));
    grant_more[1]   = |(mask1 & ~({{(RSD_CHUNK_COLS - 1) {1'b0}}, 1'b1} << pos1));
    case (cfg_row_policy)
      RSD_POLICY_OPEN: grant_ap = {RSD_NUM_SLOTS{1'b0}};
      RSD_POLICY_ADAPTIVE: grant_ap = ~grant_keep & ~grant_more & ~grant_stream;
      default: grant_ap = {RSD_NUM_SLOTS{1'b1}};
    endcase
  end

  // Last chunk of a streamed row
  reg [RSD_NUM_SLOTS-1:0] grant_walked;

  always @* begin
    grant_walked[0] = found0 & cand_last[pick0] & cand_streamed[pick0];
    grant_walked[1] = found1 & cand_last[pick1] & cand_streamed[pick1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_local_q <= {NUM_CODES{1'b0}};
      bank_walk_q  <= {NUM_CODES{1'b0}};
    end else begin
      if (found0 && grant_keep[0]) begin
        bank_local_q[cand_bank_s2[pick0*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
      end
      if (found1 && grant_keep[1]) begin
        bank_local_q[cand_bank_s2[pick1*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
      end
      if (sc_row_valid && (sc_row_cmd == RSD_CMD_ACT)) begin
        bank_local_q[sc_row_bank] <= 1'b0;
      end
      if (grant_walked[0]) begin
        bank_walk_q[cand_bank_s2[pick0*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
      end
      if (grant_walked[1]) begin
        bank_walk_q[cand_bank_s2[pick1*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
      end
      if (sc_row_valid && (sc_row_cmd == RSD_CMD_PRE)) begin
        bank_walk_q[sc_row_bank] <= 1'b0;
      end
    end
  end

  // Port registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= {(HISTORY * RSD_NUM_SLOTS) {1'b0}};
      grant_write_q <= {(HISTORY * RSD_NUM_SLOTS) {1'b0}};
      grant_entry_q <= {(HISTORY * RSD_NUM_SLOTS * ENTRY_W) {1'b0}};
      grant_pos_q   <= {(HISTORY * RSD_NUM_SLOTS * RSD_POS_W) {1'b0}};
      col_ap_q      <= {RSD_NUM_SLOTS{1'b0}};
      col_bank_q    <= {(RSD_NUM_SLOTS * RSD_BANK_W) {1'b0}};
      col_col_q     <= {(RSD_NUM_SLOTS * RSD_COL_W) {1'b0}};
      group_rr_q    <= {GROUP_W{1'b0}};
      slot_kept_q   <= {RSD_NUM_SLOTS{1'b0}};
      slot_group_q  <= {(RSD_NUM_SLOTS * GROUP_W) {1'b0}};
    end else begin
      grant_valid_q <= {grant_valid_q[(HISTORY-1)*RSD_NUM_SLOTS-1:0], found1, found0};
      grant_write_q <= {grant_write_q[(HISTORY-1)*RSD_NUM_SLOTS-1:0], cand_write_s2, cand_write_s2};
      grant_entry_q <= {
        grant_entry_q[(HISTORY-1)*RSD_NUM_SLOTS*ENTRY_W-1:0],
        cand_entry_s2[pick1*ENTRY_W+:ENTRY_W],
        cand_entry_s2[pick0*ENTRY_W+:ENTRY_W]
      };
      grant_pos_q <= {grant_pos_q[(HISTORY-1)*RSD_NUM_SLOTS*RSD_POS_W-1:0], pos1, pos0};
      col_ap_q <= grant_ap;
      col_bank_q <= {
        cand_bank_s2[pick1*RSD_BANK_W+:RSD_BANK_W], cand_bank_s2[pick0*RSD_BANK_W+:RSD_BANK_W]
      };
      col_col_q <= {
        cand_chunk_s2[pick1*RSD_CHUNK_W+:RSD_CHUNK_W],
        pos1,
        cand_chunk_s2[pick0*RSD_CHUNK_W+:RSD_CHUNK_W],
        pos0
      };
      if (found1) begin
        group_rr_q <= group1 + 1'b1;
      end else if (found0) begin
        group_rr_q <= group0 + 1'b1;
      end
      slot_kept_q  <= {found1, found0};
      slot_group_q <= {group1, group0};
    end
  end

  // ==========================================================================
  // STATISTICS
  // ==========================================================================

  // A row hit is a column command to a row that already served one since its ACT.
  reg last_write_q;
  reg turnaround_q;
  reg [RSD_NUM_SLOTS-1:0] row_hit_q;
  reg [NUM_CODES-1:0] row_used_q;
  wire [RSD_BANK_W-1:0] port_bank0;
  wire [RSD_BANK_W-1:0] port_bank1;

  assign port_bank0 = col_bank_q[RSD_BANK_W-1:0];
  assign port_bank1 = col_bank_q[RSD_BANK_W+:RSD_BANK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= 1'b0;
      turnaround_q <= 1'b0;
      row_hit_q    <= {RSD_NUM_SLOTS{1'b0}};
      row_used_q   <= {NUM_CODES{1'b0}};
    end else begin
      turnaround_q <= (|sc_col_valid) & (sc_col_write[0] != last_write_q);
      row_hit_q <= {
        sc_col_valid[1] & row_used_q[port_bank1], sc_col_valid[0] & row_used_q[port_bank0]
      };
      if (|sc_col_valid) begin
        last_write_q <= sc_col_write[0];
      end
      if (sc_col_valid[0]) begin
        row_used_q[port_bank0] <= 1'b1;
      end
      if (sc_col_valid[1]) begin
        row_used_q[port_bank1] <= 1'b1;
      end
      if (sc_row_valid && (sc_row_cmd == RSD_CMD_ACT)) begin
        row_used_q[sc_row_bank] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================


  assign sc_col_valid = grant_valid_q[RSD_NUM_SLOTS-1:0];
  assign sc_col_write = grant_write_q[RSD_NUM_SLOTS-1:0];
  assign sc_col_ap = col_ap_q;
  assign sc_col_bank = col_bank_q;
  assign sc_col_col = col_col_q;
  assign sc_col_entry = grant_entry_q[RSD_NUM_SLOTS*ENTRY_W-1:0];
  assign sc_col_pos = grant_pos_q[RSD_NUM_SLOTS*RSD_POS_W-1:0];
  assign sc_write_mode = write_mode_q;
  assign sc_stat_turnaround = turnaround_q;
  assign sc_stat_row_hit = row_hit_q;

endmodule
