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
  output reg [INDEX_W-1:0] pick_index;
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
  wire [NUM_ENTRIES-1:0] complete;
  wire [NUM_ENTRIES-1:0] ready;
  wire [NUM_ENTRIES-1:0] ready_after;
  wire [NUM_ENTRIES-1:0] pick_pool;
  wire [NUM_ENTRIES-1:0] pick_onehot;
  wire [1:0] pick_slot;
  integer entry;

  assign complete = {err_busy_q, rq_rd_done};
  assign ready = head_q & complete;
  assign ready_after = ready & rr_mask_q;
  assign pick_pool = (|ready_after) ? ready_after : ready;
  assign pick_onehot = pick_pool & ~(pick_pool - 1'b1);
  assign pick_valid = pick_enable && (|ready);

  always @* begin
    pick_index = {INDEX_W{1'b0}};
    for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin
      if (pick_onehot[entry]) begin
        pick_index = pick_index | entry[INDEX_W-1:0];
      end
    end
  end

  assign pick_id = entry_id_q[pick_index];
  assign pick_beats_m1 = entry_beats_m1_q[pick_index];
  assign pick_last = entry_last_q[pick_index];
  assign pick_err = (pick_index >= NUM_QUEUE_ENTRIES[INDEX_W-1:0]);
  assign pick_slot = pick_index[1:0];  // error slots start at a multiple of four

  // RELEASE AND LINK
  // A pick leaves the list at once because the drain returns beats in pick order. A chunk that
  // links behind the tail picked in the same clock becomes head directly, since the tail's
  // successor pointer is written too late to be followed.
  wire release_has_succ;
  wire [INDEX_W-1:0] release_succ;
  wire [AXI_ID_W-1:0] release_id;
  wire link_tail_valid;
  wire [INDEX_W-1:0] link_tail;
  wire link_bypass;
  wire link_head;

  assign release_has_succ = pick_valid && succ_valid_q[pick_index];
  assign release_succ = succ_q[pick_index];
  assign release_id = entry_id_q[pick_index];
  assign link_tail_valid = tail_valid_q[link_id_q];
  assign link_tail = tail_q[link_id_q];
  assign link_bypass = link_tail_valid && pick_valid && (pick_index == link_tail);
  assign link_head = !link_tail_valid || link_bypass;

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
      if (pick_valid && pick_err) begin
        err_busy_q[pick_slot] <= 1'b0;
      end

      // release the picked entry
      if (pick_valid) begin
        rr_mask_q <= ~(pick_onehot | (pick_onehot - 1'b1));
        head_q[pick_index] <= 1'b0;
        succ_valid_q[pick_index] <= 1'b0;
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
