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
    cfg_t_rcd,
    cfg_t_ccdl,
    rq_rd_pend,
    rq_rd_issue,
    rq_rd_bank,
    rq_rd_row,
    rq_rd_chunk,
    rq_rd_hit,
    rq_rd_older,
    rq_rd_urgent,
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
  input wire [RSD_TIMER_W-1:0] cfg_t_rcd;  // slots
  input wire [RSD_TIMER_W-1:0] cfg_t_ccdl;

  // ENTRY STATE FROM RSD_RQ
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  input wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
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
  localparam integer COUNT_W = ENTRY_W + 1;
  localparam integer MODE_DWELL_W = 5;  // 31 clocks per direction when both have urgent entries
  localparam integer EXTEND_W = RSD_TIMER_W + 2;  // h(tRCD + 3 c) + 4 at the largest timer values
  localparam [RSD_TIMER_W-1:0] MIN_SPACING = 2;  // slots between two columns to one bank
  localparam [RSD_TIMER_W+1:0] EXTEND_PIPE = 4;  // clocks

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
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_pend_s1;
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
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_pend_s1;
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
  wire rd_urgent_wait_s1;
  wire wr_urgent_wait_s1;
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
      .rd_pend_s1(rd_pend_s1),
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
      .wr_pend_s1(wr_pend_s1),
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
      .urgent_row_s1(urgent_row_s1),
      .rd_urgent_wait_s1(rd_urgent_wait_s1),
      .wr_urgent_wait_s1(wr_urgent_wait_s1)
  );

  // ==========================================================================
  // STAGE 2
  // ==========================================================================

  // Read/write mode
  reg [MODE_DWELL_W-1:0] mode_dwell_q;  // clocks since the last switch, saturating
  reg [QUEUE_DEPTH-1:0] write_batch_q;  // live writes of the clock write mode began
  wire [COUNT_W-1:0] wr_issue_count;
  genvar gentry;
  wire [QUEUE_DEPTH-1:0] wr_issue_any_s1;

  generate
    for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_wr_issue_any_s1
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

  // Window extension
  // A row opened by an urgent ACT of the current mode keeps the mode past its dwell while
  // that entry still hits it with a column that may issue, because the other direction's
  // urgent entries could otherwise close the row before tRCD lets a column out. The bit of
  // an entry is set by its ACT on the row slot and waits for the hit bit, which the queue
  // shows a clock after the ACT. It clears once the hit has shown and dropped, when the
  // entry has no column left, and at every switch. Hazards and fills keep a column from
  // counting, so an entry held by the other direction cannot hold the mode.
  wire sc_row_urgent_act;
  wire sc_row_write;
  wire [ENTRY_W-1:0] sc_row_entry;
  wire to_write;
  wire to_read;
  reg [QUEUE_DEPTH-1:0] rd_opened_q;  // an urgent ACT of this read mode opened the entry's row
  reg [QUEUE_DEPTH-1:0] rd_opened_hit_q;  // and its hit bit has shown since
  reg [QUEUE_DEPTH-1:0] wr_opened_q;
  reg [QUEUE_DEPTH-1:0] wr_opened_hit_q;
  reg [QUEUE_DEPTH-1:0] rd_opened_next;
  reg [QUEUE_DEPTH-1:0] wr_opened_next;
  reg [QUEUE_DEPTH-1:0] rd_opened_live;
  reg [QUEUE_DEPTH-1:0] wr_opened_live;
  reg rd_extend_s1;
  reg wr_extend_s1;
  integer opened_entry;

  always @* begin
    for (opened_entry = 0; opened_entry < QUEUE_DEPTH; opened_entry = opened_entry + 1) begin
      rd_opened_next[opened_entry] = (rd_opened_q[opened_entry] &
          ~(rd_opened_hit_q[opened_entry] & ~rq_rd_hit[opened_entry])) |
          (sc_row_urgent_act & ~sc_row_write & ~write_mode_q &
           (sc_row_entry == opened_entry[ENTRY_W-1:0]));
      rd_opened_next[opened_entry] = rd_opened_next[opened_entry] & ~to_write & ~to_read &
          (|(rq_rd_pend[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
             ~port_rd_mask[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]));
      rd_opened_live[opened_entry] = rd_opened_next[opened_entry] &
          (|(rq_rd_issue[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
             ~port_rd_mask[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]));

      wr_opened_next[opened_entry] = (wr_opened_q[opened_entry] &
          ~(wr_opened_hit_q[opened_entry] & ~rq_wr_hit[opened_entry])) |
          (sc_row_urgent_act & sc_row_write & write_mode_q &
           (sc_row_entry == opened_entry[ENTRY_W-1:0]));
      wr_opened_next[opened_entry] = wr_opened_next[opened_entry] & ~to_write & ~to_read &
          (|(rq_wr_pend[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
             ~port_wr_mask[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]));
      wr_opened_live[opened_entry] = wr_opened_next[opened_entry] &
          (|(rq_wr_issue[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
             ~port_wr_mask[opened_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]));
    end
  end

  // Extension limit
  // E = h(tRCD + 3 c) + 4 with c = max(tCCDL, 2) slots, which covers the pipeline and the four
  // columns of a chunk after an ACT in the last clock of the dwell.
  wire [RSD_TIMER_W-1:0] col_spacing;
  wire [EXTEND_W-1:0] extend_slots;
  wire [EXTEND_W-1:0] extend_clocks;
  reg [EXTEND_W-1:0] extend_limit_q;
  reg [EXTEND_W-1:0] extend_count_q;  // clocks the extension kept the mode

  assign col_spacing = (cfg_t_ccdl < MIN_SPACING) ? MIN_SPACING : cfg_t_ccdl;
  assign extend_slots = {2'b00, cfg_t_rcd} + {1'b0, col_spacing, 1'b0} + {2'b00, col_spacing} + 1'b1;
  assign extend_clocks = (extend_slots >> 1) + EXTEND_PIPE;

  wire rd_live;
  wire wr_live;
  wire rd_urgent_live;
  wire wr_urgent_live;
  wire batch_live;
  wire dwell_done;
  wire extend_room;
  wire rd_extend;
  wire wr_extend;
  wire urgent_pulls_read;
  wire urgent_pulls_write;

  assign rd_live = |rd_alive_s1;
  assign wr_live = |wr_alive_s1;
  // Urgent entries hold the mode against the watermarks. With urgent entries in
  // both directions the mode alternates after a dwell, because an overloaded PC
  // would otherwise starve the direction it is not in.
  assign rd_urgent_live = rd_urgent_wait_s1;
  assign wr_urgent_live = wr_urgent_wait_s1;
  assign dwell_done = &mode_dwell_q;
  // An urgent ACT on the row slot counts in its own clock, a clock before its
  // entry's bit is seen.
  assign extend_room = extend_count_q < extend_limit_q;
  assign rd_extend = extend_room &
      (rd_extend_s1 | (sc_row_urgent_act & ~sc_row_write & ~write_mode_q));
  assign wr_extend = extend_room & (wr_extend_s1 | (sc_row_urgent_act & sc_row_write & write_mode_q));
  assign urgent_pulls_read = rd_urgent_live &
      (~wr_urgent_live | (write_mode_q & dwell_done & ~wr_extend));
  assign urgent_pulls_write = wr_urgent_live &
      (~rd_urgent_live | (~write_mode_q & dwell_done & ~rd_extend));

  // Urgent ACTs at a switch
  // Stage 3 drops an urgent ACT whose direction is not the mode of the next clock, in which it would
  // reach the port, while the other direction has urgent entries. Its row would get no extension,
  // and the other direction could precharge it before its first column. With an urgent entry
  // waiting, the urgency terms alone decide the next mode, so no watermark logic feeds the row pick.
  wire urgent_next_write;
  wire rd_act_stop;
  wire wr_act_stop;

  assign urgent_next_write = write_mode_q ? ~urgent_pulls_read : urgent_pulls_write;
  assign rd_act_stop = wr_urgent_live & urgent_next_write;
  assign wr_act_stop = rd_urgent_live & ~urgent_next_write;

  assign to_write = ~write_mode_q & (urgent_pulls_write |
      (~rd_urgent_live & wr_live & ((wr_issue_count >= cfg_wr_high) | ~rd_live)));
  // Write mode drains its whole batch before the low watermark can end it, so
  // the youngest writes of a batch are not left behind a read stream.
  assign batch_live = |(write_batch_q & wr_alive_s1);
  assign to_read = write_mode_q & (urgent_pulls_read |
      (~wr_urgent_live & rd_live & (((wr_issue_count <= cfg_wr_low) & ~batch_live) | ~wr_live)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_q    <= 1'b0;
      mode_dwell_q    <= {MODE_DWELL_W{1'b0}};
      write_batch_q   <= {QUEUE_DEPTH{1'b0}};
      rd_opened_q     <= {QUEUE_DEPTH{1'b0}};
      rd_opened_hit_q <= {QUEUE_DEPTH{1'b0}};
      wr_opened_q     <= {QUEUE_DEPTH{1'b0}};
      wr_opened_hit_q <= {QUEUE_DEPTH{1'b0}};
      rd_extend_s1    <= 1'b0;
      wr_extend_s1    <= 1'b0;
      extend_limit_q  <= {EXTEND_W{1'b0}};
      extend_count_q  <= {EXTEND_W{1'b0}};
    end else begin
      write_mode_q    <= (write_mode_q | to_write) & ~to_read;
      write_batch_q   <= (to_write ? wr_alive_s1 : write_batch_q) & wr_alive_s1;
      rd_opened_q     <= rd_opened_next;
      rd_opened_hit_q <= rd_opened_next & (rd_opened_hit_q | rq_rd_hit);
      wr_opened_q     <= wr_opened_next;
      wr_opened_hit_q <= wr_opened_next & (wr_opened_hit_q | rq_wr_hit);
      rd_extend_s1    <= |rd_opened_live;
      wr_extend_s1    <= |wr_opened_live;
      extend_limit_q  <= extend_clocks;
      if (to_write || to_read) begin
        mode_dwell_q <= {MODE_DWELL_W{1'b0}};
      end else if (!dwell_done) begin
        mode_dwell_q <= mode_dwell_q + 1'b1;
      end
      if (to_write || to_read) begin
        extend_count_q <= {EXTEND_W{1'b0}};
      end else if (dwell_done && rd_urgent_live && wr_urgent_live) begin
        extend_count_q <= extend_count_q + 1'b1;
      end
    end
  end

  // Candidate picks
  wire [NUM_CANDS-1:0] cand_valid_s2;
  wire cand_write_s2;
  wire [NUM_CANDS*ENTRY_W-1:0] cand_entry_s2;
  wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask_s2;
  wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_pend_s2;
  wire [NUM_CANDS*RSD_BANK_W-1:0] cand_bank_s2;
  wire [NUM_CANDS*RSD_CHUNK_W-1:0] cand_chunk_s2;
  wire [NUM_CANDS-1:0] cand_urgent_s2;
  wire [NUM_CANDS-1:0] cand_keep_s2;
  wire cand_oldest_valid_s2;
  wire [RSD_BG_W-1:0] cand_oldest_group_s2;
  wire [NUM_ROW_CANDS-1:0] row_valid_s2;
  wire [NUM_ROW_CANDS-1:0] row_act_s2;
  wire [NUM_ROW_CANDS*RSD_BANK_W-1:0] row_bank_s2;
  wire [NUM_ROW_CANDS*ROW_W-1:0] row_row_s2;
  wire [NUM_ROW_CANDS-1:0] row_urgent_s2;
  wire [NUM_ROW_CANDS*ENTRY_W-1:0] row_entry_s2;
  wire [NUM_ROW_CANDS-1:0] row_write_s2;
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
      .rd_pend_s1(rd_pend_s1),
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
      .wr_pend_s1(wr_pend_s1),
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
      .cand_pend_s2(cand_pend_s2),
      .cand_bank_s2(cand_bank_s2),
      .cand_chunk_s2(cand_chunk_s2),
      .cand_urgent_s2(cand_urgent_s2),
      .cand_keep_s2(cand_keep_s2),
      .cand_oldest_valid_s2(cand_oldest_valid_s2),
      .cand_oldest_group_s2(cand_oldest_group_s2),
      .row_valid_s2(row_valid_s2),
      .row_act_s2(row_act_s2),
      .row_bank_s2(row_bank_s2),
      .row_row_s2(row_row_s2),
      .row_urgent_s2(row_urgent_s2),
      .row_entry_s2(row_entry_s2),
      .row_write_s2(row_write_s2),
      .idle_valid_s2(idle_valid_s2),
      .idle_bank_s2(idle_bank_s2)
  );

  // ==========================================================================
  // STAGE 3
  // ==========================================================================

  // Row slot
  wire row_next_pre;
  wire row_next_prea;
  wire [RSD_BANK_W-1:0] row_next_bank;
  wire row_cancel;
  wire col_hold_all;
  wire col_hold_bank;

  rsd_sched_row #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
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
      .rd_act_stop(rd_act_stop),
      .wr_act_stop(wr_act_stop),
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
      .row_entry_s2(row_entry_s2),
      .row_write_s2(row_write_s2),
      .rd_pre_s1(rd_pre_s1),
      .rd_bank_s1(rd_bank_s1),
      .wr_pre_s1(wr_pre_s1),
      .wr_bank_s1(wr_bank_s1),
      .idle_valid_s2(idle_valid_s2),
      .idle_bank_s2(idle_bank_s2),
      .row_next_pre(row_next_pre),
      .row_next_prea(row_next_prea),
      .row_next_bank(row_next_bank),
      .row_cancel(row_cancel),
      .col_hold_all(col_hold_all),
      .col_hold_bank(col_hold_bank),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_row_mr(sc_row_mr),
      .sc_row_value(sc_row_value),
      .sc_ref_ack(sc_ref_ack),
      .sc_init_ack(sc_init_ack),
      .sc_row_urgent_act(sc_row_urgent_act),
      .sc_row_write(sc_row_write),
      .sc_row_entry(sc_row_entry)
  );

  // Column slots
  rsd_sched_col #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_col (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_policy(cfg_row_policy),
      .init_stop(init_stop),
      .rq_hold_pos(rq_hold_pos),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .ref_req_bank(ref_req_bank),
      .col_hold_all(col_hold_all),
      .col_hold_bank(col_hold_bank),
      .cand_valid_s2(cand_valid_s2),
      .cand_write_s2(cand_write_s2),
      .cand_entry_s2(cand_entry_s2),
      .cand_mask_s2(cand_mask_s2),
      .cand_pend_s2(cand_pend_s2),
      .cand_bank_s2(cand_bank_s2),
      .cand_chunk_s2(cand_chunk_s2),
      .cand_urgent_s2(cand_urgent_s2),
      .cand_keep_s2(cand_keep_s2),
      .cand_oldest_valid_s2(cand_oldest_valid_s2),
      .cand_oldest_group_s2(cand_oldest_group_s2),
      .row_next_pre(row_next_pre),
      .row_next_prea(row_next_prea),
      .row_next_bank(row_next_bank),
      .row_cancel(row_cancel),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .sc_col_col(sc_col_col),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos)
  );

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

  assign port_bank0 = sc_col_bank[RSD_BANK_W-1:0];
  assign port_bank1 = sc_col_bank[RSD_BANK_W+:RSD_BANK_W];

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

  assign sc_write_mode = write_mode_q;
  assign sc_stat_turnaround = turnaround_q;
  assign sc_stat_row_hit = row_hit_q;

endmodule
