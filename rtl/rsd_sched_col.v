// Stage 3 column slot choice and the column command registers.
module rsd_sched_col #(
    parameter integer NUM_BANKS   = 48,
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    cfg_row_policy,
    init_stop,
    rq_hold_pos,
    bk_rd_ok,
    bk_wr_ok,
    ref_req_bank,
    col_hold_all,
    col_hold_bank,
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
    row_next_pre,
    row_next_prea,
    row_next_bank,
    row_cancel,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    sc_col_col,
    sc_col_entry,
    sc_col_pos
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_CODES = 1 << RSD_BANK_W;
  localparam integer NUM_GROUPS = 1 << RSD_BG_W;
  localparam integer NUM_RANKS = 2;  // first and second candidate of a bank group
  localparam integer NUM_CANDS = NUM_GROUPS * NUM_RANKS;
  localparam integer NUM_CASES = NUM_GROUPS + 1;  // slot 0 took group 0 to 3, or nothing
  localparam integer HISTORY = 3;  // clocks a granted column can still show as pending
  localparam integer GROUP_W = RSD_BG_W;

  input wire clk;
  input wire rst_n;
  input wire [RSD_POLICY_W-1:0] cfg_row_policy;
  input wire init_stop;
  input wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;

  // BANK LEGALITY
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;

  // FORCED REFRESH HOLDS
  input wire [RSD_BANK_W-1:0] ref_req_bank;
  input wire col_hold_all;
  input wire col_hold_bank;  // no column to ref_req_bank

  // COLUMN CANDIDATES FROM STAGE 2
  input wire [NUM_CANDS-1:0] cand_valid_s2;
  input wire cand_write_s2;
  input wire [NUM_CANDS*ENTRY_W-1:0] cand_entry_s2;
  input wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_mask_s2;
  input wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_pend_s2;  // columns still to issue
  input wire [NUM_CANDS*RSD_BANK_W-1:0] cand_bank_s2;
  input wire [NUM_CANDS*RSD_CHUNK_W-1:0] cand_chunk_s2;
  input wire [NUM_CANDS-1:0] cand_urgent_s2;
  input wire [NUM_CANDS-1:0] cand_keep_s2;
  input wire cand_oldest_valid_s2;  // an urgent column candidate waits
  input wire [GROUP_W-1:0] cand_oldest_group_s2;  // bank group of the oldest one

  // ROW COMMAND OF THE SAME CLOCK
  input wire row_next_pre;
  input wire row_next_prea;
  input wire [RSD_BANK_W-1:0] row_next_bank;
  output reg row_cancel;  // a column takes the bank of the PRE or PREA

  // ROW COMMAND ON THE PORT
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;

  // PHY COLUMN SLOTS AND THEIR QUEUE TAGS
  output wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  output wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  output wire [RSD_NUM_SLOTS*RSD_COL_W-1:0] sc_col_col;
  output wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  output wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;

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

  // Registers of the port and the grant history
  reg [HISTORY*RSD_NUM_SLOTS-1:0] grant_valid_q;  // entry 0 is on the port
  reg [HISTORY*RSD_NUM_SLOTS-1:0] grant_write_q;
  reg [HISTORY*RSD_NUM_SLOTS*ENTRY_W-1:0] grant_entry_q;
  reg [HISTORY*RSD_NUM_SLOTS*RSD_POS_W-1:0] grant_pos_q;
  reg [RSD_NUM_SLOTS*RSD_BANK_W-1:0] col_bank_q;
  reg [RSD_NUM_SLOTS*RSD_COL_W-1:0] col_col_q;
  reg [RSD_NUM_SLOTS-1:0] col_ap_q;
  reg [RSD_NUM_SLOTS-1:0] col_keep_q;  // the column on the port sets bank_local_q
  reg [RSD_NUM_SLOTS-1:0] col_walked_q;  // the column on the port sets bank_walk_q
  reg [NUM_CODES-1:0] bank_local_q;  // the open row has had two entries hitting it
  reg [NUM_CODES-1:0] bank_walk_q;  // the last row was streamed to its last chunk
  reg [GROUP_W-1:0] group_rr_q;
  reg [RSD_NUM_SLOTS-1:0] slot_kept_q;  // slot served a group last clock
  reg [RSD_NUM_SLOTS*GROUP_W-1:0] slot_group_q;

  // ==========================================================================
  // CANDIDATE STATE
  // ==========================================================================

  // Live columns
  // Stage 2 sees the queue three clocks late, so a column granted in any of the
  // last three clocks is masked, or a WR would issue twice.
  reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_live;
  reg [NUM_CANDS*RSD_CHUNK_COLS-1:0] cand_first;  // lowest live column, one-hot
  reg [NUM_CANDS-1:0] cand_last;  // the lowest live column leaves nothing pending
  reg [ENTRY_W-1:0] cand_entry;
  reg [RSD_CHUNK_COLS-1:0] stale_mask;
  reg [RSD_CHUNK_COLS-1:0] live;
  reg [RSD_CHUNK_COLS-1:0] lowest;
  integer cand;
  integer past;

  always @* begin
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin
      cand_entry = cand_entry_s2[cand*ENTRY_W+:ENTRY_W];
      stale_mask = {RSD_CHUNK_COLS{1'b0}};
      for (past = 0; past < HISTORY * RSD_NUM_SLOTS; past = past + 1) begin
        if (grant_valid_q[past] && (grant_write_q[past] == cand_write_s2) &&
            (grant_entry_q[past*ENTRY_W+:ENTRY_W] == cand_entry)) begin
          stale_mask[grant_pos_q[past*RSD_POS_W+:RSD_POS_W]] = 1'b1;
        end
      end
      live = cand_mask_s2[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] & ~stale_mask & ~rq_hold_pos;
      lowest = live & ~(live - 1'b1);
      cand_live[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] = live;
      cand_first[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] = lowest;
      cand_last[cand] = ~|(cand_pend_s2[cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] & ~stale_mask & ~lowest);
    end
  end

  // Row-close hints
  // A hint set by the columns on the port is written to the bank arrays one
  // clock later, so the compare with the port bank stands in for that write.
  reg [NUM_CANDS-1:0] cand_streamed;  // the candidate's bank streams its rows
  reg [NUM_CANDS-1:0] cand_walked;  // last chunk of a streamed row
  reg [NUM_CANDS-1:0] cand_close;  // adaptive policy closes the row
  reg [RSD_BANK_W-1:0] hint_bank;
  reg hint_last;
  reg port_streamed;
  integer hint_cand;
  integer port_slot;

  always @* begin
    for (hint_cand = 0; hint_cand < NUM_CANDS; hint_cand = hint_cand + 1) begin
      hint_bank = cand_bank_s2[hint_cand*RSD_BANK_W+:RSD_BANK_W];
      hint_last = &cand_chunk_s2[hint_cand*RSD_CHUNK_W+:RSD_CHUNK_W];
      port_streamed = 1'b0;
      for (port_slot = 0; port_slot < RSD_NUM_SLOTS; port_slot = port_slot + 1) begin
        if ((col_keep_q[port_slot] || col_walked_q[port_slot]) &&
            (col_bank_q[port_slot*RSD_BANK_W+:RSD_BANK_W] == hint_bank)) begin
          port_streamed = 1'b1;
        end
      end
      cand_streamed[hint_cand] = bank_local_q[hint_bank] | bank_walk_q[hint_bank] | port_streamed;
      cand_walked[hint_cand] = hint_last & cand_streamed[hint_cand];
      cand_close[hint_cand] = ~cand_keep_s2[hint_cand] & cand_last[hint_cand] &
          ~(cand_streamed[hint_cand] & ~hint_last);
    end
  end

  // ==========================================================================
  // SLOT LEGALITY
  // ==========================================================================

  // The same-clock row command is left out here. An ACT, REFpb, REFab, MRS,
  // SRE or SRX needs its banks closed and a column needs its bank open, so the
  // bank flags keep them apart, and a PRE or PREA that meets a column is
  // cancelled instead.
  reg [NUM_CANDS-1:0] cand_ok0;
  reg [NUM_CANDS-1:0] cand_ok1;
  reg [RSD_BANK_W-1:0] ok_bank;
  reg ok_common;
  integer ok_cand;

  always @* begin
    for (ok_cand = 0; ok_cand < NUM_CANDS; ok_cand = ok_cand + 1) begin
      ok_bank = cand_bank_s2[ok_cand*RSD_BANK_W+:RSD_BANK_W];
      ok_common = cand_valid_s2[ok_cand] &
          (|cand_live[ok_cand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]) &
          ~(col_hold_bank & (ok_bank == ref_req_bank));
      cand_ok0[ok_cand] = ok_common & (cand_write_s2 ? wr_ok_pad[{1'b0, ok_bank}] :
          rd_ok_pad[{1'b0, ok_bank}]);
      cand_ok1[ok_cand] = ok_common & (cand_write_s2 ? wr_ok_pad[{1'b1, ok_bank}] :
          rd_ok_pad[{1'b1, ok_bank}]);
    end
  end

  // ==========================================================================
  // SLOT 0
  // ==========================================================================

  // Preferred groups
  // The bank group of the oldest urgent candidate takes the place of the group a slot kept, so both
  // slots offer it first. Both inputs are registers, which keeps the choice off the slot paths.
  wire [RSD_NUM_SLOTS-1:0] prefer;
  wire [RSD_NUM_SLOTS*GROUP_W-1:0] prefer_group;

  assign prefer = cand_oldest_valid_s2 ? {RSD_NUM_SLOTS{1'b1}} : slot_kept_q;
  assign prefer_group = cand_oldest_valid_s2 ? {RSD_NUM_SLOTS{cand_oldest_group_s2}} : slot_group_q;

  wire found0;
  wire [GROUP_W-1:0] group0;
  wire [NUM_CANDS-1:0] pick0;

  rsd_sched_group u_slot0 (
      .cand_ok(cand_ok0),
      .cand_urgent(cand_urgent_s2),
      .kept(prefer[0]),
      .kept_group(prefer_group[GROUP_W-1:0]),
      .group_rr(group_rr_q),
      .found(found0),
      .group(group0),
      .pick(pick0)
  );

  // ==========================================================================
  // SLOT 1
  // ==========================================================================

  // Slot 1 takes another bank group at another column position. It is chosen
  // for every outcome of slot 0 at once, and slot 0 then selects one.
  wire [NUM_CASES-1:0] case_found1;
  wire [NUM_CASES*GROUP_W-1:0] case_group1;
  wire [NUM_CASES*NUM_CANDS-1:0] case_pick1;
  wire [NUM_CASES*RSD_CHUNK_COLS-1:0] case_pos1;  // one-hot

  genvar case_index;
  genvar gcand;
  generate
    for (case_index = 0; case_index < NUM_CASES; case_index = case_index + 1) begin : g_case
      wire [RSD_CHUNK_COLS-1:0] taken;  // column position of slot 0
      wire [NUM_CANDS-1:0] ok;
      wire [NUM_CANDS*RSD_CHUNK_COLS-1:0] first;
      wire [NUM_CANDS-1:0] pick;

      if (case_index < NUM_GROUPS) begin : g_taken
        assign taken = cand_ok0[case_index*NUM_RANKS] ?
            cand_first[(case_index*NUM_RANKS)*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] :
            cand_first[(case_index*NUM_RANKS+1)*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      end else begin : g_none
        assign taken = {RSD_CHUNK_COLS{1'b0}};
      end

      for (gcand = 0; gcand < NUM_CANDS; gcand = gcand + 1) begin : g_cand
        localparam integer GROUP = gcand / NUM_RANKS;
        wire [RSD_CHUNK_COLS-1:0] rest;

        assign rest = cand_live[gcand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] & ~taken;
        assign first[gcand*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] = rest & ~(rest - 1'b1);
        assign ok[gcand] = cand_ok1[gcand] & (|rest) & (GROUP != case_index);
      end

      rsd_sched_group u_slot1 (
          .cand_ok(ok),
          .cand_urgent(cand_urgent_s2),
          .kept(prefer[1]),
          .kept_group(prefer_group[GROUP_W+:GROUP_W]),
          .group_rr(group_rr_q),
          .found(case_found1[case_index]),
          .group(case_group1[case_index*GROUP_W+:GROUP_W]),
          .pick(pick)
      );

      assign case_pick1[case_index*NUM_CANDS+:NUM_CANDS] = pick;

      rsd_sched_select #(
          .NUM_ENTRIES(NUM_CANDS),
          .WIDTH(RSD_CHUNK_COLS)
      ) u_pos1 (
          .select(pick),
          .data  (first),
          .result(case_pos1[case_index*RSD_CHUNK_COLS+:RSD_CHUNK_COLS])
      );
    end
  endgenerate

  // ==========================================================================
  // GRANTS
  // ==========================================================================

  // Outcome of slot 0 selects slot 1
  reg [NUM_CASES-1:0] case_taken;
  reg found1;
  reg [GROUP_W-1:0] group1;
  reg [NUM_CANDS-1:0] pick1;
  reg [RSD_CHUNK_COLS-1:0] first1;
  integer group_index;
  integer case_number;

  always @* begin
    for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin
      case_taken[group_index] = pick0[group_index*NUM_RANKS] | pick0[group_index*NUM_RANKS+1];
    end
    case_taken[NUM_GROUPS] = ~found0;
    found1 = 1'b0;
    group1 = {GROUP_W{1'b0}};
    pick1 = {NUM_CANDS{1'b0}};
    first1 = {RSD_CHUNK_COLS{1'b0}};
    for (case_number = 0; case_number < NUM_CASES; case_number = case_number + 1) begin
      found1 = found1 | (case_taken[case_number] & case_found1[case_number]);
      group1 = group1 | ({GROUP_W{case_taken[case_number]}} &
          case_group1[case_number*GROUP_W+:GROUP_W]);
      pick1 = pick1 | ({NUM_CANDS{case_taken[case_number]}} &
          case_pick1[case_number*NUM_CANDS+:NUM_CANDS]);
      first1 = first1 | ({RSD_CHUNK_COLS{case_taken[case_number]}} &
          case_pos1[case_number*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]);
    end
  end

  // Granted fields
  // A forced PREA and the channel stop take both slots away at the end.
  wire stop;
  wire [RSD_NUM_SLOTS-1:0] grant_valid;
  wire [RSD_NUM_SLOTS*NUM_CANDS-1:0] grant_pick;
  wire [RSD_CHUNK_COLS-1:0] first0;
  wire [RSD_NUM_SLOTS*ENTRY_W-1:0] grant_entry;
  wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] grant_bank;
  wire [RSD_NUM_SLOTS*RSD_CHUNK_W-1:0] grant_chunk;
  wire [RSD_NUM_SLOTS-1:0] grant_close;
  wire [RSD_NUM_SLOTS-1:0] grant_last;
  wire [RSD_NUM_SLOTS-1:0] grant_keep;
  wire [RSD_NUM_SLOTS-1:0] grant_walked;
  wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] grant_pos;
  reg [RSD_NUM_SLOTS-1:0] grant_ap;

  assign stop = init_stop | col_hold_all;
  assign grant_valid = {found1, found0} & {RSD_NUM_SLOTS{~stop}};
  assign grant_pick = {pick1, pick0};

  rsd_sched_select #(
      .NUM_ENTRIES(NUM_CANDS),
      .WIDTH(RSD_CHUNK_COLS)
  ) u_first0 (
      .select(pick0),
      .data  (cand_first),
      .result(first0)
  );

  reg [RSD_POS_W-1:0] pos0;
  reg [RSD_POS_W-1:0] pos1;
  integer pos_index;

  always @* begin
    pos0 = {RSD_POS_W{1'b0}};
    pos1 = {RSD_POS_W{1'b0}};
    for (pos_index = 0; pos_index < RSD_CHUNK_COLS; pos_index = pos_index + 1) begin
      pos0 = pos0 | ({RSD_POS_W{first0[pos_index]}} & pos_index[RSD_POS_W-1:0]);
      pos1 = pos1 | ({RSD_POS_W{first1[pos_index]}} & pos_index[RSD_POS_W-1:0]);
    end
  end

  assign grant_pos = {pos1, pos0};

  // Candidate fields, packed per candidate for the one-hot selects
  localparam integer PACK_W = ENTRY_W + RSD_BANK_W + RSD_CHUNK_W + 4;
  wire [NUM_CANDS*PACK_W-1:0] cand_pack;

  genvar gpack;
  generate
    for (gpack = 0; gpack < NUM_CANDS; gpack = gpack + 1) begin : g_pack
      assign cand_pack[gpack*PACK_W+:PACK_W] = {
        cand_last[gpack],
        cand_walked[gpack],
        cand_keep_s2[gpack],
        cand_close[gpack],
        cand_chunk_s2[gpack*RSD_CHUNK_W+:RSD_CHUNK_W],
        cand_bank_s2[gpack*RSD_BANK_W+:RSD_BANK_W],
        cand_entry_s2[gpack*ENTRY_W+:ENTRY_W]
      };
    end

    for (slot = 0; slot < RSD_NUM_SLOTS; slot = slot + 1) begin : g_grant
      rsd_sched_select #(
          .NUM_ENTRIES(NUM_CANDS),
          .WIDTH(PACK_W)
      ) u_fields (
          .select(grant_pick[slot*NUM_CANDS+:NUM_CANDS]),
          .data(cand_pack),
          .result({
            grant_last[slot],
            grant_walked[slot],
            grant_keep[slot],
            grant_close[slot],
            grant_chunk[slot*RSD_CHUNK_W+:RSD_CHUNK_W],
            grant_bank[slot*RSD_BANK_W+:RSD_BANK_W],
            grant_entry[slot*ENTRY_W+:ENTRY_W]
          })
      );
    end
  endgenerate

  // Closed page, and the unused code 3, precharge after the last column of each entry unless another
  // entry hits the row, which would otherwise lose the row it was counted to get once.
  always @* begin
    case (cfg_row_policy)
      RSD_POLICY_OPEN: grant_ap = {RSD_NUM_SLOTS{1'b0}};
      RSD_POLICY_ADAPTIVE: grant_ap = grant_close;
      default: grant_ap = grant_last & ~grant_keep;
    endcase
  end

  // Row command cancelled by a column
  reg column_on_row_bank;
  integer cancel_cand;

  always @* begin
    column_on_row_bank = 1'b0;
    for (cancel_cand = 0; cancel_cand < NUM_CANDS; cancel_cand = cancel_cand + 1) begin
      if ((pick0[cancel_cand] || pick1[cancel_cand]) &&
          (cand_bank_s2[cancel_cand*RSD_BANK_W+:RSD_BANK_W] == row_next_bank)) begin
        column_on_row_bank = 1'b1;
      end
    end
    row_cancel = ~stop & ((row_next_pre & column_on_row_bank) | (row_next_prea & (found0 | found1)));
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================

  // Bank hints
  // A column and an ACT or PRE of one clock never share a bank, so the order
  // of set and clear below does not matter.
  integer set_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_local_q <= {NUM_CODES{1'b0}};
      bank_walk_q  <= {NUM_CODES{1'b0}};
    end else begin
      for (set_slot = 0; set_slot < RSD_NUM_SLOTS; set_slot = set_slot + 1) begin
        if (col_keep_q[set_slot]) begin
          bank_local_q[col_bank_q[set_slot*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
        end
        if (col_walked_q[set_slot]) begin
          bank_walk_q[col_bank_q[set_slot*RSD_BANK_W+:RSD_BANK_W]] <= 1'b1;
        end
      end
      if (sc_row_valid && (sc_row_cmd == RSD_CMD_ACT)) begin
        bank_local_q[sc_row_bank] <= 1'b0;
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
      col_keep_q    <= {RSD_NUM_SLOTS{1'b0}};
      col_walked_q  <= {RSD_NUM_SLOTS{1'b0}};
      group_rr_q    <= {GROUP_W{1'b0}};
      slot_kept_q   <= {RSD_NUM_SLOTS{1'b0}};
      slot_group_q  <= {(RSD_NUM_SLOTS * GROUP_W) {1'b0}};
    end else begin
      grant_valid_q <= {grant_valid_q[(HISTORY-1)*RSD_NUM_SLOTS-1:0], grant_valid};
      grant_write_q <= {grant_write_q[(HISTORY-1)*RSD_NUM_SLOTS-1:0], cand_write_s2, cand_write_s2};
      grant_entry_q <= {grant_entry_q[(HISTORY-1)*RSD_NUM_SLOTS*ENTRY_W-1:0], grant_entry};
      grant_pos_q <= {grant_pos_q[(HISTORY-1)*RSD_NUM_SLOTS*RSD_POS_W-1:0], grant_pos};
      col_ap_q <= grant_ap;
      col_bank_q <= grant_bank;
      col_col_q <= {
        grant_chunk[RSD_CHUNK_W+:RSD_CHUNK_W],
        grant_pos[RSD_POS_W+:RSD_POS_W],
        grant_chunk[RSD_CHUNK_W-1:0],
        grant_pos[RSD_POS_W-1:0]
      };
      col_keep_q <= grant_valid & grant_keep;
      col_walked_q <= grant_valid & grant_walked;
      if (grant_valid[1]) begin
        group_rr_q <= group1 + 1'b1;
      end else if (grant_valid[0]) begin
        group_rr_q <= group0 + 1'b1;
      end
      slot_kept_q  <= grant_valid;
      slot_group_q <= {group1, group0};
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

endmodule
