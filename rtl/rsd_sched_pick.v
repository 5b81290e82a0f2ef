// Stage 2 of the scheduler, picking column and row candidates by age.
module rsd_sched_pick #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    write_mode,
    rd_issue_s1,
    rd_pend_s1,
    rd_bank_s1,
    rd_row_s1,
    rd_chunk_s1,
    rd_hit_s1,
    rd_urgent_s1,
    rd_act_s1,
    rd_pre_s1,
    rd_keep_s1,
    rd_ahead_s1,
    wr_issue_s1,
    wr_pend_s1,
    wr_bank_s1,
    wr_row_s1,
    wr_chunk_s1,
    wr_hit_s1,
    wr_urgent_s1,
    wr_act_s1,
    wr_pre_s1,
    wr_keep_s1,
    wr_ahead_s1,
    idle_valid_s1,
    idle_bank_s1,
    cand_valid_s2,
    cand_write_s2,
    cand_entry_s2,
    cand_mask_s2,
    cand_pend_s2,
    cand_bank_s2,
    cand_chunk_s2,
    cand_urgent_s2,
    cand_keep_s2,
    cand_oldest_valid_s2,
    cand_oldest_group_s2,
    row_valid_s2,
    row_act_s2,
    row_bank_s2,
    row_row_s2,
    row_urgent_s2,
    row_entry_s2,
    row_write_s2,
    idle_valid_s2,
    idle_bank_s2
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_GROUPS = 1 << RSD_BG_W;
  localparam integer NUM_RANKS = 2;  // first and second candidate of a bank group
  localparam integer NUM_CANDS = NUM_GROUPS * NUM_RANKS;
  localparam integer NUM_ROW_CANDS = NUM_GROUPS;  // one per bank group
  localparam integer GROUP_W = RSD_BG_W;
  localparam integer COL_PACK_W = ENTRY_W + 2 * RSD_CHUNK_COLS + RSD_BANK_W + RSD_CHUNK_W + 2;
  localparam integer ROW_PACK_W = 1 + RSD_BANK_W + ROW_W + 1 + ENTRY_W + 1;

  // Column candidate fields, low to high
  localparam integer CP_ENTRY = 0;
  localparam integer CP_MASK = CP_ENTRY + ENTRY_W;
  localparam integer CP_BANK = CP_MASK + RSD_CHUNK_COLS;
  localparam integer CP_CHUNK = CP_BANK + RSD_BANK_W;
  localparam integer CP_URGENT = CP_CHUNK + RSD_CHUNK_W;
  localparam integer CP_KEEP = CP_URGENT + 1;
  localparam integer CP_PEND = CP_KEEP + 1;

  // Row candidate fields, low to high
  localparam integer RP_ACT = 0;
  localparam integer RP_BANK = RP_ACT + 1;
  localparam integer RP_ROW = RP_BANK + RSD_BANK_W;
  localparam integer RP_URGENT = RP_ROW + ROW_W;
  localparam integer RP_ENTRY = RP_URGENT + 1;
  localparam integer RP_WRITE = RP_ENTRY + ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire write_mode;

  // READ ENTRIES FROM STAGE 1
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_issue_s1;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_pend_s1;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rd_bank_s1;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rd_row_s1;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rd_chunk_s1;
  input wire [QUEUE_DEPTH-1:0] rd_hit_s1;
  input wire [QUEUE_DEPTH-1:0] rd_urgent_s1;
  input wire [QUEUE_DEPTH-1:0] rd_act_s1;
  input wire [QUEUE_DEPTH-1:0] rd_pre_s1;
  input wire [QUEUE_DEPTH-1:0] rd_keep_s1;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rd_ahead_s1;

  // WRITE ENTRIES FROM STAGE 1
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_issue_s1;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_pend_s1;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] wr_bank_s1;
  input wire [QUEUE_DEPTH*ROW_W-1:0] wr_row_s1;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] wr_chunk_s1;
  input wire [QUEUE_DEPTH-1:0] wr_hit_s1;
  input wire [QUEUE_DEPTH-1:0] wr_urgent_s1;
  input wire [QUEUE_DEPTH-1:0] wr_act_s1;
  input wire [QUEUE_DEPTH-1:0] wr_pre_s1;
  input wire [QUEUE_DEPTH-1:0] wr_keep_s1;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] wr_ahead_s1;

  // IDLE ROW FROM STAGE 1
  input wire idle_valid_s1;
  input wire [RSD_BANK_W-1:0] idle_bank_s1;

  // COLUMN CANDIDATES, TWO PER BANK GROUP
  output reg [NUM_CANDS-1:0] cand_valid_s2;  // [group*2+rank]
  output reg cand_write_s2;
  output reg [NUM_CANDS*ENTRY_W-1:0] cand_entry_s2;
  output reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask_s2;  // issuable columns
  output reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_pend_s2;  // columns still to issue
  output reg [NUM_CANDS*RSD_BANK_W-1:0] cand_bank_s2;
  output reg [NUM_CANDS*RSD_CHUNK_W-1:0] cand_chunk_s2;
  output reg [NUM_CANDS-1:0] cand_urgent_s2;
  output reg [NUM_CANDS-1:0] cand_keep_s2;  // another entry hits the row
  output reg cand_oldest_valid_s2;  // an urgent column candidate waits
  output reg [GROUP_W-1:0] cand_oldest_group_s2;  // bank group of the oldest one

  // ROW CANDIDATES IN ORDER OF PREFERENCE, ONE PER BANK GROUP
  output reg [NUM_ROW_CANDS-1:0] row_valid_s2;
  output reg [NUM_ROW_CANDS-1:0] row_act_s2;  // ACT, else PRE
  output reg [NUM_ROW_CANDS*RSD_BANK_W-1:0] row_bank_s2;
  output reg [NUM_ROW_CANDS*ROW_W-1:0] row_row_s2;
  output reg [NUM_ROW_CANDS-1:0] row_urgent_s2;
  output reg [NUM_ROW_CANDS*ENTRY_W-1:0] row_entry_s2;
  output reg [NUM_ROW_CANDS-1:0] row_write_s2;

  // IDLE ROW TO CLOSE
  output reg idle_valid_s2;
  output reg [RSD_BANK_W-1:0] idle_bank_s2;

  genvar gentry;

  // Packed entry fields
  // A row-hit entry is a candidate whatever its bank timers say. Stage 3 checks
  // the timers as they are in its own clock, so a candidate whose wait ends in
  // between, after an ACT or a turnaround, goes out two clocks earlier.
  wire [QUEUE_DEPTH*COL_PACK_W-1:0] rd_col_pack;
  wire [QUEUE_DEPTH*COL_PACK_W-1:0] wr_col_pack;
  wire [QUEUE_DEPTH*ROW_PACK_W-1:0] rd_row_pack;
  wire [QUEUE_DEPTH*ROW_PACK_W-1:0] wr_row_pack;
  wire [QUEUE_DEPTH-1:0] rd_col_ready;
  wire [QUEUE_DEPTH-1:0] wr_col_ready;

  generate
    for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_pack
      localparam [ENTRY_W-1:0] NUMBER = gentry;

      assign rd_col_ready[gentry] = rd_hit_s1[gentry] &
          (|rd_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]);
      assign wr_col_ready[gentry] = wr_hit_s1[gentry] &
          (|wr_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]);

      assign rd_col_pack[gentry*COL_PACK_W+:COL_PACK_W] = {
        rd_pend_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS],
        rd_keep_s1[gentry],
        rd_urgent_s1[gentry],
        rd_chunk_s1[gentry*RSD_CHUNK_W+:RSD_CHUNK_W],
        rd_bank_s1[gentry*RSD_BANK_W+:RSD_BANK_W],
        rd_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS],
        NUMBER
      };
      assign wr_col_pack[gentry*COL_PACK_W+:COL_PACK_W] = {
        wr_pend_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS],
        wr_keep_s1[gentry],
        wr_urgent_s1[gentry],
        wr_chunk_s1[gentry*RSD_CHUNK_W+:RSD_CHUNK_W],
        wr_bank_s1[gentry*RSD_BANK_W+:RSD_BANK_W],
        wr_issue_s1[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS],
        NUMBER
      };
      assign rd_row_pack[gentry*ROW_PACK_W+:ROW_PACK_W] = {
        1'b0,
        NUMBER,
        rd_urgent_s1[gentry],
        rd_row_s1[gentry*ROW_W+:ROW_W],
        rd_bank_s1[gentry*RSD_BANK_W+:RSD_BANK_W],
        rd_act_s1[gentry]
      };
      assign wr_row_pack[gentry*ROW_PACK_W+:ROW_PACK_W] = {
        1'b1,
        NUMBER,
        wr_urgent_s1[gentry],
        wr_row_s1[gentry*ROW_W+:ROW_W],
        wr_bank_s1[gentry*RSD_BANK_W+:RSD_BANK_W],
        wr_act_s1[gentry]
      };
    end
  endgenerate

  // Column candidates of the current direction
  wire [QUEUE_DEPTH-1:0] col_ready;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] col_ahead;
  wire [QUEUE_DEPTH*COL_PACK_W-1:0] col_pack;

  assign col_ready = write_mode ? wr_col_ready : rd_col_ready;
  assign col_ahead = write_mode ? wr_ahead_s1 : rd_ahead_s1;
  assign col_pack  = write_mode ? wr_col_pack : rd_col_pack;

  wire [NUM_CANDS-1:0] cand_valid_d;
  wire [NUM_CANDS*COL_PACK_W-1:0] cand_pack_d;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      wire [QUEUE_DEPTH-1:0] group_ready;
      wire [QUEUE_DEPTH-1:0] first;
      wire [QUEUE_DEPTH-1:0] second;

      for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_member
        assign group_ready[gentry] = col_ready[gentry] &
            (col_pack[gentry*COL_PACK_W+CP_BANK+RSD_BA_W+:GROUP_W] == group);
      end

      rsd_sched_oldest #(
          .NUM_ENTRIES(QUEUE_DEPTH)
      ) u_oldest (
          .ready (group_ready),
          .ahead (col_ahead),
          .first (first),
          .second(second)
      );

      rsd_sched_select #(
          .NUM_ENTRIES(QUEUE_DEPTH),
          .WIDTH(COL_PACK_W)
      ) u_select_first (
          .select(first),
          .data  (col_pack),
          .result(cand_pack_d[(group*NUM_RANKS)*COL_PACK_W+:COL_PACK_W])
      );

      rsd_sched_select #(
          .NUM_ENTRIES(QUEUE_DEPTH),
          .WIDTH(COL_PACK_W)
      ) u_select_second (
          .select(second),
          .data  (col_pack),
          .result(cand_pack_d[(group*NUM_RANKS+1)*COL_PACK_W+:COL_PACK_W])
      );

      assign cand_valid_d[group*NUM_RANKS]   = |first;
      assign cand_valid_d[group*NUM_RANKS+1] = |second;
    end
  endgenerate

  // Bank groups of the entries
  wire [QUEUE_DEPTH*GROUP_W-1:0] rd_group;
  wire [QUEUE_DEPTH*GROUP_W-1:0] wr_group;
  wire [QUEUE_DEPTH*GROUP_W-1:0] col_group;

  generate
    for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_entry_group
      assign rd_group[gentry*GROUP_W+:GROUP_W] = rd_bank_s1[gentry*RSD_BANK_W+RSD_BA_W+:GROUP_W];
      assign wr_group[gentry*GROUP_W+:GROUP_W] = wr_bank_s1[gentry*RSD_BANK_W+RSD_BA_W+:GROUP_W];
    end
  endgenerate

  assign col_group = write_mode ? wr_group : rd_group;

  // Oldest urgent column candidate
  // Both column slots try its bank group first, so urgent entries of different bank groups are served
  // in age order rather than in the round-robin order of the groups.
  wire [QUEUE_DEPTH-1:0] col_urgent;
  wire [QUEUE_DEPTH-1:0] col_urgent_first;
  wire [GROUP_W-1:0] col_urgent_group;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_DEPTH-1:0] col_urgent_second;
  /* verilator lint_on UNUSEDSIGNAL */

  assign col_urgent = col_ready & (write_mode ? wr_urgent_s1 : rd_urgent_s1);

  rsd_sched_oldest #(
      .NUM_ENTRIES(QUEUE_DEPTH)
  ) u_col_urgent (
      .ready (col_urgent),
      .ahead (col_ahead),
      .first (col_urgent_first),
      .second(col_urgent_second)
  );

  rsd_sched_select #(
      .NUM_ENTRIES(QUEUE_DEPTH),
      .WIDTH(GROUP_W)
  ) u_col_urgent_group (
      .select(col_urgent_first),
      .data  (col_group),
      .result(col_urgent_group)
  );

  // Row candidates, one per bank group
  // Each bank group offers its oldest entry that needs an ACT or a PRE, taken from the current
  // mode unless only the other direction has one there or the other one alone is urgent. Four
  // bank groups give stage 3 a legal ACT in most clocks even while the last two ACTs still show
  // as stale candidates and tRRDL holds their groups. The order rotates every clock, so no
  // bank group is preferred for long.
  wire [QUEUE_DEPTH-1:0] rd_row_ready;
  wire [QUEUE_DEPTH-1:0] wr_row_ready;
  wire [NUM_GROUPS-1:0] group_row_valid;
  wire [NUM_GROUPS*ROW_PACK_W-1:0] group_row_pack;

  assign rd_row_ready = rd_act_s1 | rd_pre_s1;
  assign wr_row_ready = wr_act_s1 | wr_pre_s1;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_row_group
      wire [QUEUE_DEPTH-1:0] rd_group_ready;
      wire [QUEUE_DEPTH-1:0] wr_group_ready;
      wire [QUEUE_DEPTH-1:0] rd_first;
      wire [QUEUE_DEPTH-1:0] wr_first;
      // Only the oldest of each group is used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QUEUE_DEPTH-1:0] rd_second;
      wire [QUEUE_DEPTH-1:0] wr_second;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_PACK_W-1:0] rd_pick;
      wire [ROW_PACK_W-1:0] wr_pick;
      wire rd_any;
      wire wr_any;
      wire pick_write;

      for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_member
        assign rd_group_ready[gentry] = rd_row_ready[gentry] &
            (rd_bank_s1[gentry*RSD_BANK_W+RSD_BA_W+:GROUP_W] == group);
        assign wr_group_ready[gentry] = wr_row_ready[gentry] &
            (wr_bank_s1[gentry*RSD_BANK_W+RSD_BA_W+:GROUP_W] == group);
      end

      rsd_sched_oldest #(
          .NUM_ENTRIES(QUEUE_DEPTH)
      ) u_rd_oldest (
          .ready (rd_group_ready),
          .ahead (rd_ahead_s1),
          .first (rd_first),
          .second(rd_second)
      );

      rsd_sched_oldest #(
          .NUM_ENTRIES(QUEUE_DEPTH)
      ) u_wr_oldest (
          .ready (wr_group_ready),
          .ahead (wr_ahead_s1),
          .first (wr_first),
          .second(wr_second)
      );

      rsd_sched_select #(
          .NUM_ENTRIES(QUEUE_DEPTH),
          .WIDTH(ROW_PACK_W)
      ) u_rd_select (
          .select(rd_first),
          .data  (rd_row_pack),
          .result(rd_pick)
      );

      rsd_sched_select #(
          .NUM_ENTRIES(QUEUE_DEPTH),
          .WIDTH(ROW_PACK_W)
      ) u_wr_select (
          .select(wr_first),
          .data  (wr_row_pack),
          .result(wr_pick)
      );

      assign rd_any = |rd_first;
      assign wr_any = |wr_first;
      assign pick_write = wr_any & (~rd_any | (wr_pick[RP_URGENT] & ~rd_pick[RP_URGENT]) |
          (write_mode & ~(rd_pick[RP_URGENT] & ~wr_pick[RP_URGENT])));
      assign group_row_valid[group] = rd_any | wr_any;
      assign group_row_pack[group*ROW_PACK_W+:ROW_PACK_W] = pick_write ? wr_pick : rd_pick;
    end
  endgenerate

  // Oldest urgent row command
  // The group order starts at the bank group of the oldest urgent entry that needs a row command, so
  // stage 3 meets it first among the urgent candidates. Between the two directions the current mode
  // goes first, as it does within a bank group.
  wire [QUEUE_DEPTH-1:0] rd_urgent_first;
  wire [QUEUE_DEPTH-1:0] wr_urgent_first;
  wire [GROUP_W-1:0] rd_urgent_group;
  wire [GROUP_W-1:0] wr_urgent_group;
  wire [QUEUE_DEPTH-1:0] rd_urgent_ready;
  wire [QUEUE_DEPTH-1:0] wr_urgent_ready;
  wire rd_urgent_row;
  wire wr_urgent_row;
  wire urgent_row_write;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_DEPTH-1:0] rd_urgent_second;
  wire [QUEUE_DEPTH-1:0] wr_urgent_second;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_urgent_ready = rd_row_ready & rd_urgent_s1;
  assign wr_urgent_ready = wr_row_ready & wr_urgent_s1;

  rsd_sched_oldest #(
      .NUM_ENTRIES(QUEUE_DEPTH)
  ) u_rd_urgent_row (
      .ready (rd_urgent_ready),
      .ahead (rd_ahead_s1),
      .first (rd_urgent_first),
      .second(rd_urgent_second)
  );

  rsd_sched_oldest #(
      .NUM_ENTRIES(QUEUE_DEPTH)
  ) u_wr_urgent_row (
      .ready (wr_urgent_ready),
      .ahead (wr_ahead_s1),
      .first (wr_urgent_first),
      .second(wr_urgent_second)
  );

  rsd_sched_select #(
      .NUM_ENTRIES(QUEUE_DEPTH),
      .WIDTH(GROUP_W)
  ) u_rd_urgent_group (
      .select(rd_urgent_first),
      .data  (rd_group),
      .result(rd_urgent_group)
  );

  rsd_sched_select #(
      .NUM_ENTRIES(QUEUE_DEPTH),
      .WIDTH(GROUP_W)
  ) u_wr_urgent_group (
      .select(wr_urgent_first),
      .data  (wr_group),
      .result(wr_urgent_group)
  );

  assign rd_urgent_row = |rd_urgent_first;
  assign wr_urgent_row = |wr_urgent_first;
  assign urgent_row_write = wr_urgent_row & (~rd_urgent_row | write_mode);

  // Rotation of the group order
  reg [GROUP_W-1:0] row_turn_q;
  reg [GROUP_W-1:0] row_start;
  reg [NUM_ROW_CANDS-1:0] row_valid_d;
  reg [NUM_ROW_CANDS*ROW_PACK_W-1:0] row_pack_d;
  reg [GROUP_W-1:0] turn_group;
  integer turn;

  always @* begin
    if (urgent_row_write) begin
      row_start = wr_urgent_group;
    end else if (rd_urgent_row) begin
      row_start = rd_urgent_group;
    end else begin
      row_start = row_turn_q;
    end
    for (turn = 0; turn < NUM_ROW_CANDS; turn = turn + 1) begin
      turn_group = row_start + turn[GROUP_W-1:0];
      row_valid_d[turn] = group_row_valid[turn_group];
      row_pack_d[turn*ROW_PACK_W+:ROW_PACK_W] = group_row_pack[turn_group*ROW_PACK_W+:ROW_PACK_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_turn_q <= {GROUP_W{1'b0}};
    end else begin
      row_turn_q <= row_turn_q + 1'b1;
    end
  end

  // UNPACKED FIELDS
  wire [NUM_CANDS*ENTRY_W-1:0] cand_entry_d;
  wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask_d;
  wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_pend_d;
  wire [NUM_CANDS*RSD_BANK_W-1:0] cand_bank_d;
  wire [NUM_CANDS*RSD_CHUNK_W-1:0] cand_chunk_d;
  wire [NUM_CANDS-1:0] cand_urgent_d;
  wire [NUM_CANDS-1:0] cand_keep_d;
  wire [NUM_ROW_CANDS-1:0] row_act_d;
  wire [NUM_ROW_CANDS*RSD_BANK_W-1:0] row_bank_d;
  wire [NUM_ROW_CANDS*ROW_W-1:0] row_row_d;
  wire [NUM_ROW_CANDS-1:0] row_urgent_d;
  wire [NUM_ROW_CANDS*ENTRY_W-1:0] row_entry_d;
  wire [NUM_ROW_CANDS-1:0] row_write_d;

  genvar cand;
  genvar row_cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand_fields
      assign cand_entry_d[cand*ENTRY_W+:ENTRY_W] = cand_pack_d[cand*COL_PACK_W+CP_ENTRY+:ENTRY_W];
      assign cand_mask_d[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          cand_pack_d[cand*COL_PACK_W+CP_MASK+:RSD_CHUNK_COLS];
      assign cand_bank_d[cand*RSD_BANK_W+:RSD_BANK_W] =
          cand_pack_d[cand*COL_PACK_W+CP_BANK+:RSD_BANK_W];
      assign cand_chunk_d[cand*RSD_CHUNK_W+:RSD_CHUNK_W] =
          cand_pack_d[cand*COL_PACK_W+CP_CHUNK+:RSD_CHUNK_W];
      assign cand_urgent_d[cand] = cand_pack_d[cand*COL_PACK_W+CP_URGENT];
      assign cand_keep_d[cand] = cand_pack_d[cand*COL_PACK_W+CP_KEEP];
      assign cand_pend_d[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          cand_pack_d[cand*COL_PACK_W+CP_PEND+:RSD_CHUNK_COLS];
    end
    for (row_cand = 0; row_cand < NUM_ROW_CANDS; row_cand = row_cand + 1) begin : g_row_fields
      assign row_act_d[row_cand] = row_pack_d[row_cand*ROW_PACK_W+RP_ACT];
      assign row_bank_d[row_cand*RSD_BANK_W+:RSD_BANK_W] =
          row_pack_d[row_cand*ROW_PACK_W+RP_BANK+:RSD_BANK_W];
      assign row_row_d[row_cand*ROW_W+:ROW_W] = row_pack_d[row_cand*ROW_PACK_W+RP_ROW+:ROW_W];
      assign row_urgent_d[row_cand] = row_pack_d[row_cand*ROW_PACK_W+RP_URGENT];
      assign row_entry_d[row_cand*ENTRY_W+:ENTRY_W] =
          row_pack_d[row_cand*ROW_PACK_W+RP_ENTRY+:ENTRY_W];
      assign row_write_d[row_cand] = row_pack_d[row_cand*ROW_PACK_W+RP_WRITE];
    end
  endgenerate

  // STAGE 2 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_s2        <= {NUM_CANDS{1'b0}};
      cand_write_s2        <= 1'b0;
      cand_entry_s2        <= {(NUM_CANDS * ENTRY_W) {1'b0}};
      cand_mask_s2         <= {(NUM_CANDS * RSD_CHUNK_COLS) {1'b0}};
      cand_pend_s2         <= {(NUM_CANDS * RSD_CHUNK_COLS) {1'b0}};
      cand_bank_s2         <= {(NUM_CANDS * RSD_BANK_W) {1'b0}};
      cand_chunk_s2        <= {(NUM_CANDS * RSD_CHUNK_W) {1'b0}};
      cand_urgent_s2       <= {NUM_CANDS{1'b0}};
      cand_keep_s2         <= {NUM_CANDS{1'b0}};
      cand_oldest_valid_s2 <= 1'b0;
      cand_oldest_group_s2 <= {GROUP_W{1'b0}};
      row_valid_s2         <= {NUM_ROW_CANDS{1'b0}};
      row_act_s2           <= {NUM_ROW_CANDS{1'b0}};
      row_bank_s2          <= {(NUM_ROW_CANDS * RSD_BANK_W) {1'b0}};
      row_row_s2           <= {(NUM_ROW_CANDS * ROW_W) {1'b0}};
      row_urgent_s2        <= {NUM_ROW_CANDS{1'b0}};
      row_entry_s2         <= {(NUM_ROW_CANDS * ENTRY_W) {1'b0}};
      row_write_s2         <= {NUM_ROW_CANDS{1'b0}};
      idle_valid_s2        <= 1'b0;
      idle_bank_s2         <= {RSD_BANK_W{1'b0}};
    end else begin
      cand_valid_s2        <= cand_valid_d;
      cand_write_s2        <= write_mode;
      cand_entry_s2        <= cand_entry_d;
      cand_mask_s2         <= cand_mask_d;
      cand_pend_s2         <= cand_pend_d;
      cand_bank_s2         <= cand_bank_d;
      cand_chunk_s2        <= cand_chunk_d;
      cand_urgent_s2       <= cand_urgent_d;
      cand_keep_s2         <= cand_keep_d;
      cand_oldest_valid_s2 <= |col_urgent_first;
      cand_oldest_group_s2 <= col_urgent_group;
      row_valid_s2         <= row_valid_d;
      row_act_s2           <= row_act_d;
      row_bank_s2          <= row_bank_d;
      row_row_s2           <= row_row_d;
      row_urgent_s2        <= row_urgent_d;
      row_entry_s2         <= row_entry_d;
      row_write_s2         <= row_write_d;
      idle_valid_s2        <= idle_valid_s1;
      idle_bank_s2         <= idle_bank_s1;
    end
  end

endmodule
