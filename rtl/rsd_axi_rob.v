// Per-ID read reorder lists over both queues' read entries and the error slots.
module rsd_axi_rob #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer AXI_ID_W = 8
) (
    clk,
    rst_n,
    link_valid,
    link_pc,
    link_err,
    link_id,
    link_beats_m1,
    link_last,
    rq_rd_entry,
    err_slot_free,
    rq_rd_done,
    pick_enable,
    pick_valid,
    pick_index,
    pick_id,
    pick_beats_m1,
    pick_last,
    pick_err
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_ERR_SLOTS = 4;
  localparam integer NUM_QUEUE_ENTRIES = RSD_NUM_PC * QUEUE_DEPTH;
  localparam integer NUM_ENTRIES = NUM_QUEUE_ENTRIES + NUM_ERR_SLOTS;
  localparam integer INDEX_W = $clog2(NUM_ENTRIES);
  localparam integer NUM_IDS = 1 << AXI_ID_W;

  input wire clk;
  input wire rst_n;

  // NEW CHUNK, IN THE CLOCK ITS QUEUE ACCEPTS IT
  input wire link_valid;
  input wire link_pc;
  input wire link_err;
  input wire [AXI_ID_W-1:0] link_id;
  input wire [RSD_AXI_LEN_W-1:0] link_beats_m1;
  input wire link_last;
  input wire [RSD_NUM_PC*ENTRY_W-1:0] rq_rd_entry;
  output wire err_slot_free;

  // COMPLETION AND DRAIN PICK
  input wire [NUM_QUEUE_ENTRIES-1:0] rq_rd_done;
  input wire pick_enable;
  output wire pick_valid;
  output wire [INDEX_W-1:0] pick_index;
  output wire [AXI_ID_W-1:0] pick_id;
  output wire [RSD_AXI_LEN_W-1:0] pick_beats_m1;
  output wire pick_last;
  output wire pick_err;

  // LIST STATE
  reg [NUM_ENTRIES-1:0] head_q;
  reg [NUM_ENTRIES-1:0] succ_valid_q;
  reg [INDEX_W-1:0] succ_q[0:NUM_ENTRIES-1];
  reg [AXI_ID_W-1:0] entry_id_q[0:NUM_ENTRIES-1];
  reg [RSD_AXI_LEN_W-1:0] entry_beats_m1_q[0:NUM_ENTRIES-1];
  reg [NUM_ENTRIES-1:0] entry_last_q;
  reg [NUM_IDS-1:0] tail_valid_q;
  reg [INDEX_W-1:0] tail_q[0:NUM_IDS-1];
  reg [NUM_ERR_SLOTS-1:0] err_busy_q;
  reg [NUM_ENTRIES-1:0] rr_mask_q;  // entries after the last pick

  // LINK STAGE
  reg link_valid_q;
  reg [INDEX_W-1:0] link_index_q;
  reg [AXI_ID_W-1:0] link_id_q;
  reg [RSD_AXI_LEN_W-1:0] link_beats_m1_q;
  reg link_last_q;

  // ERROR SLOT ALLOCATION
  reg [1:0] err_free_slot;
  integer slot;

  always @* begin
    err_free_slot = 2'd0;
    for (slot = NUM_ERR_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!err_busy_q[slot]) begin
        err_free_slot = slot[1:0];
      end
    end
  end

  assign err_slot_free = !(&err_busy_q);

  wire [ENTRY_W-1:0] link_entry;
  wire [INDEX_W-1:0] link_index;

  assign link_entry = rq_rd_entry[link_pc*ENTRY_W+:ENTRY_W];
  assign link_index = link_err ? (NUM_QUEUE_ENTRIES[INDEX_W-1:0] + {{(INDEX_W - 2) {1'b0}}, err_free_slot})
      : ({{(INDEX_W - 1) {1'b0}}, link_pc} * QUEUE_DEPTH[INDEX_W-1:0]
      + {{(INDEX_W - ENTRY_W) {1'b0}}, link_entry});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_index_q <= {INDEX_W{1'b0}};
      link_id_q <= {AXI_ID_W{1'b0}};
      link_beats_m1_q <= {RSD_AXI_LEN_W{1'b0}};
      link_last_q <= 1'b0;
    end else begin
      link_valid_q <= link_valid;
      if (link_valid) begin
        link_index_q <= link_index;
        link_id_q <= link_id;
        link_beats_m1_q <= link_beats_m1;
        link_last_q <= link_last;
      end
    end
  end

  // ROUND-ROBIN PICK
  // Three trees select the fields, so that each select drives few bits. The list updates take
  // their own copy of the pick valid, to keep their load off the port.
  localparam integer TAG_W = INDEX_W + 1;  // index, err
  localparam integer BEATS_W = RSD_AXI_LEN_W + 1;  // beats, last
  localparam integer NUM_CANDIDATES = 2 * NUM_ENTRIES;
  localparam integer PREFIX_LEVELS = $clog2(NUM_CANDIDATES);

  wire [NUM_ENTRIES-1:0] complete;
  wire [NUM_ENTRIES-1:0] ready;
  wire [NUM_ENTRIES-1:0] ready_after;
  wire [NUM_ENTRIES*TAG_W-1:0] entry_tag;
  wire [NUM_ENTRIES*AXI_ID_W-1:0] entry_id;
  wire [NUM_ENTRIES*BEATS_W-1:0] entry_beats;
  wire first_valid;
  wire unused_id_valid;
  wire unused_beats_valid;
  wire release_valid;
  integer entry;

  assign complete = {err_busy_q, rq_rd_done};
  assign ready = head_q & complete;
  assign ready_after = ready & rr_mask_q;
  assign release_valid = pick_enable && (|ready);

  genvar leaf;
  generate
    for (leaf = 0; leaf < NUM_ENTRIES; leaf = leaf + 1) begin : g_field
      localparam integer LEAF_INDEX = leaf;
      localparam [0:0] LEAF_ERR = (leaf >= NUM_QUEUE_ENTRIES);
      assign entry_tag[leaf*TAG_W+:TAG_W] = {LEAF_INDEX[INDEX_W-1:0], LEAF_ERR};
      assign entry_id[leaf*AXI_ID_W+:AXI_ID_W] = entry_id_q[leaf];
      assign entry_beats[leaf*BEATS_W+:BEATS_W] = {entry_beats_m1_q[leaf], entry_last_q[leaf]};
    end
  endgenerate

  rsd_axi_rob_select #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .FIELD_W(TAG_W)
  ) u_select_tag (
      .head(head_q),
      .complete(complete),
      .rr_mask(rr_mask_q),
      .field(entry_tag),
      .first_valid(first_valid),
      .first_field({pick_index, pick_err})
  );

  rsd_axi_rob_select #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .FIELD_W(AXI_ID_W)
  ) u_select_id (
      .head(head_q),
      .complete(complete),
      .rr_mask(rr_mask_q),
      .field(entry_id),
      .first_valid(unused_id_valid),
      .first_field(pick_id)
  );

  rsd_axi_rob_select #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .FIELD_W(BEATS_W)
  ) u_select_beats (
      .head(head_q),
      .complete(complete),
      .rr_mask(rr_mask_q),
      .field(entry_beats),
      .first_valid(unused_beats_valid),
      .first_field({pick_beats_m1, pick_last})
  );

  assign pick_valid = pick_enable && first_valid;

  // PICK AS ONE-HOT
  // The list updates find the pick again with a prefix OR, so that the pick outputs drive only
  // their ports. The ready entries after the last pick are listed ahead of all ready entries, and
  // the first candidate of this doubled list is the pick.
  wire [NUM_CANDIDATES-1:0] candidate;
  wire [NUM_CANDIDATES-1:0] candidate_below;  // an earlier candidate is ready
  wire [NUM_CANDIDATES-1:0] candidate_first;
  wire [NUM_ENTRIES-1:0] pick_onehot;
  wire [NUM_ENTRIES-1:0] rr_mask_next;
  wire [NUM_ERR_SLOTS-1:0] err_onehot;
  wire release_err;
  wire [1:0] release_slot;
  wire any_after;

  assign candidate = {ready, ready_after};

  genvar level;
  generate
    for (level = 0; level <= PREFIX_LEVELS; level = level + 1) begin : g_prefix
      wire [NUM_CANDIDATES-1:0] seen;
      if (level == 0) begin : g_start
        assign seen = {candidate[NUM_CANDIDATES-2:0], 1'b0};
      end else begin : g_step
        assign seen = g_prefix[level-1].seen | (g_prefix[level-1].seen << (1 << (level - 1)));
      end
    end
  endgenerate

  assign candidate_below = g_prefix[PREFIX_LEVELS].seen;
  assign candidate_first = candidate & ~candidate_below;
  assign pick_onehot = candidate_first[NUM_ENTRIES-1:0] | candidate_first[NUM_CANDIDATES-1:NUM_ENTRIES];
  assign any_after = candidate_below[NUM_ENTRIES];
  assign rr_mask_next = any_after ? candidate_below[NUM_ENTRIES-1:0] :
      candidate_below[NUM_CANDIDATES-1:NUM_ENTRIES];

  assign err_onehot = pick_onehot[NUM_ENTRIES-1:NUM_QUEUE_ENTRIES];
  assign release_err = |err_onehot;
  assign release_slot = {err_onehot[3] || err_onehot[2], err_onehot[3] || err_onehot[1]};

  // RELEASE AND LINK
  // A pick leaves the list at once because the drain returns beats in pick order. A chunk that
  // links behind the tail picked in the same clock becomes head directly, since the tail's
  // successor pointer is written too late to be followed.
  wire release_has_succ;
  reg [INDEX_W-1:0] release_succ;
  reg [AXI_ID_W-1:0] release_id;
  reg link_tail_picked;
  wire link_tail_valid;
  wire [INDEX_W-1:0] link_tail;
  wire link_bypass;
  wire link_head;

  assign release_has_succ = release_valid && (|(pick_onehot & succ_valid_q));
  assign link_tail_valid = tail_valid_q[link_id_q];
  assign link_tail = tail_q[link_id_q];

  always @* begin
    release_succ = {INDEX_W{1'b0}};
    release_id = {AXI_ID_W{1'b0}};
    link_tail_picked = 1'b0;
    for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin
      if (pick_onehot[entry]) begin
        release_succ = release_succ | succ_q[entry];
        release_id = release_id | entry_id_q[entry];
        link_tail_picked = link_tail_picked | (link_tail == entry[INDEX_W-1:0]);
      end
    end
  end

  assign link_bypass = link_tail_valid && release_valid && link_tail_picked;
  assign link_head   = !link_tail_valid || link_bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {NUM_ENTRIES{1'b0}};
      succ_valid_q <= {NUM_ENTRIES{1'b0}};
      entry_last_q <= {NUM_ENTRIES{1'b0}};
      rr_mask_q <= {NUM_ENTRIES{1'b0}};
      err_busy_q <= {NUM_ERR_SLOTS{1'b0}};
      tail_valid_q <= {NUM_IDS{1'b0}};
      for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin
        succ_q[entry] <= {INDEX_W{1'b0}};
        entry_id_q[entry] <= {AXI_ID_W{1'b0}};
        entry_beats_m1_q[entry] <= {RSD_AXI_LEN_W{1'b0}};
      end
      for (entry = 0; entry < NUM_IDS; entry = entry + 1) begin
        tail_q[entry] <= {INDEX_W{1'b0}};
      end
    end else begin
      // error slot taken at acceptance, returned at pick
      if (link_valid && link_err) begin
        err_busy_q[err_free_slot] <= 1'b1;
      end
      if (release_valid && release_err) begin
        err_busy_q[release_slot] <= 1'b0;
      end

      // release the picked entry
      if (release_valid) begin
        rr_mask_q <= rr_mask_next;
        head_q <= head_q & ~pick_onehot;
        succ_valid_q <= succ_valid_q & ~pick_onehot;
        if (release_has_succ) begin
          head_q[release_succ] <= 1'b1;
        end else begin
          tail_valid_q[release_id] <= 1'b0;
        end
      end

      // link the new chunk, after the release so that its tail update wins
      if (link_valid_q) begin
        head_q[link_index_q] <= link_head;
        succ_valid_q[link_index_q] <= 1'b0;
        entry_id_q[link_index_q] <= link_id_q;
        entry_beats_m1_q[link_index_q] <= link_beats_m1_q;
        entry_last_q[link_index_q] <= link_last_q;
        if (!link_head) begin
          succ_q[link_tail] <= link_index_q;
          succ_valid_q[link_tail] <= 1'b1;
        end
        tail_valid_q[link_id_q] <= 1'b1;
        tail_q[link_id_q] <= link_index_q;
      end
    end
  end

endmodule
