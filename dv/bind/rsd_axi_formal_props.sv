// Per-ID order, head and progress checks for the read reorder lists of rsd_axi.
module rsd_axi_formal_props #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic link_valid,
    input logic link_pc,
    input logic link_err,
    input logic [AXI_ID_W-1:0] link_id,
    input logic [7:0] link_beats_m1,
    input logic link_last,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] rq_rd_entry,
    input logic err_slot_free,
    input logic [2*QUEUE_DEPTH-1:0] rq_rd_done,
    input logic pick_enable,
    input logic pick_valid,
    input logic [$clog2(2*QUEUE_DEPTH+4)-1:0] pick_index,
    input logic [AXI_ID_W-1:0] pick_id,
    input logic [7:0] pick_beats_m1,
    input logic pick_last,
    input logic pick_err,
    input logic [2*QUEUE_DEPTH+3:0] head_q
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_ERR_SLOTS = 4;
  localparam integer NUM_QUEUE_ENTRIES = 2 * QUEUE_DEPTH;
  localparam integer NUM_ENTRIES = NUM_QUEUE_ENTRIES + NUM_ERR_SLOTS;
  localparam integer INDEX_W = $clog2(NUM_ENTRIES);
  localparam integer NUM_IDS = 1 << AXI_ID_W;
  localparam integer SEQ_W = $clog2(NUM_ENTRIES) + 1;  // link order inside one ID
  localparam integer WAIT_BOUND = NUM_ENTRIES - 1;  // clocks a complete head can be passed over
  localparam integer WAIT_W = $clog2(WAIT_BOUND + 2);

  // INDEX OF A NEW CHUNK
  // Error slots are taken lowest first.
  logic [NUM_ERR_SLOTS-1:0] err_taken_q;
  logic [INDEX_W-1:0] err_index;
  logic [INDEX_W-1:0] new_index;

  always_comb begin
    err_index = '0;
    for (int slot = NUM_ERR_SLOTS - 1; slot >= 0; slot--) begin
      if (!err_taken_q[slot]) err_index = INDEX_W'(NUM_QUEUE_ENTRIES + slot);
    end
  end

  assign new_index = link_err ? err_index :
      INDEX_W'(link_pc) * INDEX_W'(QUEUE_DEPTH) + INDEX_W'(rq_rd_entry[link_pc*ENTRY_W+:ENTRY_W]);

  // SHADOW LISTS
  // A chunk joins its list one clock after acceptance, as in the design. An
  // entry's place is its link number inside its ID, and the head is the
  // entry whose number equals the count of entries served for that ID.
  logic stage_valid_q;
  logic [INDEX_W-1:0] stage_index_q;
  logic [AXI_ID_W-1:0] stage_id_q;
  logic [7:0] stage_beats_q;
  logic stage_last_q;

  logic [NUM_ENTRIES-1:0] listed_q;
  logic [AXI_ID_W-1:0] id_q[NUM_ENTRIES];
  logic [SEQ_W-1:0] seq_q[NUM_ENTRIES];
  logic [7:0] beats_q[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] last_q;
  logic [SEQ_W-1:0] linked_q[NUM_IDS];
  logic [SEQ_W-1:0] served_q[NUM_IDS];

  logic [NUM_ENTRIES-1:0] pick_onehot;
  logic [NUM_ENTRIES-1:0] err_pick;

  assign pick_onehot = NUM_ENTRIES'(pick_valid) << pick_index;
  assign err_pick = pick_onehot >> NUM_QUEUE_ENTRIES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_taken_q <= '0;
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
      stage_id_q <= '0;
      stage_beats_q <= '0;
      stage_last_q <= 1'b0;
      listed_q <= '0;
      last_q <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        id_q[e] <= '0;
        seq_q[e] <= '0;
        beats_q[e] <= '0;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        linked_q[id] <= '0;
        served_q[id] <= '0;
      end
    end else begin
      err_taken_q <= (err_taken_q & ~err_pick[NUM_ERR_SLOTS-1:0]) |
          (NUM_ERR_SLOTS'(link_valid && link_err) << (err_index - INDEX_W'(NUM_QUEUE_ENTRIES)));
      stage_valid_q <= link_valid;
      if (link_valid) begin
        stage_index_q <= new_index;
        stage_id_q <= link_id;
        stage_beats_q <= link_beats_m1;
        stage_last_q <= link_last;
      end
      if (pick_valid) served_q[id_q[pick_index]] <= served_q[id_q[pick_index]] + 1'b1;
      listed_q <= (listed_q & ~pick_onehot) | (NUM_ENTRIES'(stage_valid_q) << stage_index_q);
      if (stage_valid_q) begin
        id_q[stage_index_q] <= stage_id_q;
        seq_q[stage_index_q] <= linked_q[stage_id_q];
        beats_q[stage_index_q] <= stage_beats_q;
        last_q[stage_index_q] <= stage_last_q;
        linked_q[stage_id_q] <= linked_q[stage_id_q] + 1'b1;
      end
    end
  end

  // HEADS AND WAITS
  logic [NUM_ENTRIES-1:0] oldest;  // listed and first of its ID
  logic [NUM_ENTRIES-1:0] complete;
  logic [NUM_ENTRIES-1:0] wait_over;
  logic [WAIT_W-1:0] wait_q[NUM_ENTRIES];

  assign complete = {err_taken_q, rq_rd_done};

  genvar e;
  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_entry
      assign oldest[e] = listed_q[e] && seq_q[e] == served_q[id_q[e]];

      // A complete head is picked within one round of the drain.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[e] <= '0;
        end else if (!(oldest[e] && complete[e] && pick_enable) || pick_onehot[e]) begin
          wait_q[e] <= '0;
        end else if (wait_q[e] <= WAIT_W'(WAIT_BOUND)) begin
          wait_q[e] <= wait_q[e] + 1'b1;
        end
      end
      assign wait_over[e] = wait_q[e] > WAIT_W'(WAIT_BOUND);
    end
  endgenerate

  // RULES
  logic bad_pick_listed, bad_pick_order, bad_pick_fields, bad_pick_done, bad_head, bad_wait;
  logic bad_err_free;

  // Nothing leaves twice or out of link order, and what leaves is what was
  // linked.
  assign bad_pick_listed = pick_valid && !listed_q[pick_index];
  assign bad_pick_order = pick_valid && !oldest[pick_index];
  assign bad_pick_fields = pick_valid && (pick_id != id_q[pick_index] ||
      pick_beats_m1 != beats_q[pick_index] || pick_last != last_q[pick_index] ||
      pick_err != (pick_index >= INDEX_W'(NUM_QUEUE_ENTRIES)));
  assign bad_pick_done = pick_valid && !complete[pick_index];

  // The design's head bits are exactly the shadow heads, one per non-empty
  // list.
  assign bad_head = head_q != oldest;
  assign bad_wait = |wait_over;
  assign bad_err_free = err_slot_free != !(&err_taken_q);

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_pick_listed : assert (!bad_pick_listed);
      a_pick_order : assert (!bad_pick_order);
      a_pick_fields : assert (!bad_pick_fields);
      a_pick_done : assert (!bad_pick_done);
      a_head : assert (!bad_head);
      a_wait : assert (!bad_wait);
      a_err_free : assert (!bad_err_free);
    end
  end
`else
  a_pick_listed :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pick_listed);
  a_pick_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pick_order);
  a_pick_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pick_fields);
  a_pick_done :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pick_done);
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_head);
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_wait);
  a_err_free :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_err_free);
`endif

endmodule

`ifndef FORMAL
bind rsd_axi_rob rsd_axi_formal_props #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .AXI_ID_W(AXI_ID_W)
) u_rsd_axi_formal_props (
    .head_q(head_q),
    .*
);
`endif
