// Free queue and drain side around rsd_axi_rob for the reorder proofs.
module axi_rob_harness #(
    parameter integer QUEUE_DEPTH = 4,
    parameter integer AXI_ID_W = 1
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
    input logic [2*QUEUE_DEPTH-1:0] rq_rd_done,
    input logic pick_enable,
    input logic free_valid,  // the queue frees a drained read entry
    input logic [$clog2(2*QUEUE_DEPTH)-1:0] free_index
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_QUEUE_ENTRIES = 2 * QUEUE_DEPTH;
  localparam integer NUM_ENTRIES = NUM_QUEUE_ENTRIES + 4;
  localparam integer INDEX_W = $clog2(NUM_ENTRIES);
  localparam integer NUM_IDS = 1 << AXI_ID_W;
  localparam integer SEQ_W = $clog2(NUM_ENTRIES) + 1;

  // DESIGN
  logic err_slot_free;
  logic pick_valid;
  logic [INDEX_W-1:0] pick_index;
  logic [AXI_ID_W-1:0] pick_id;
  logic [7:0] pick_beats_m1;
  logic pick_last;
  logic pick_err;

  rsd_axi_rob #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W(AXI_ID_W)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_pc(link_pc),
      .link_err(link_err),
      .link_id(link_id),
      .link_beats_m1(link_beats_m1),
      .link_last(link_last),
      .rq_rd_entry(rq_rd_entry),
      .err_slot_free(err_slot_free),
      .rq_rd_done(rq_rd_done),
      .pick_enable(pick_enable),
      .pick_valid(pick_valid),
      .pick_index(pick_index),
      .pick_id(pick_id),
      .pick_beats_m1(pick_beats_m1),
      .pick_last(pick_last),
      .pick_err(pick_err)
  );

  rsd_axi_formal_props #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W(AXI_ID_W)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_pc(link_pc),
      .link_err(link_err),
      .link_id(link_id),
      .link_beats_m1(link_beats_m1),
      .link_last(link_last),
      .rq_rd_entry(rq_rd_entry),
      .err_slot_free(err_slot_free),
      .rq_rd_done(rq_rd_done),
      .pick_enable(pick_enable),
      .pick_valid(pick_valid),
      .pick_index(pick_index),
      .pick_id(pick_id),
      .pick_beats_m1(pick_beats_m1),
      .pick_last(pick_last),
      .pick_err(pick_err),
      .head_q(u_rob.head_q)
  );

  // RESET
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  // QUEUE ENTRY MODEL
  // A read entry is taken at acceptance, drains after its pick and is freed
  // by the queue later. Done is a level from some clock after acceptance
  // until the free.
  logic [NUM_QUEUE_ENTRIES-1:0] taken_q;
  logic [NUM_QUEUE_ENTRIES-1:0] draining_q;
  logic [NUM_QUEUE_ENTRIES-1:0] done_q;
  logic [NUM_QUEUE_ENTRIES-1:0] new_onehot, free_onehot, pick_queue;
  logic [ENTRY_W-1:0] new_entry;

  assign new_entry = rq_rd_entry[link_pc*ENTRY_W+:ENTRY_W];
  assign new_onehot = NUM_QUEUE_ENTRIES'(link_valid && !link_err) <<
      (INDEX_W'(link_pc) * INDEX_W'(QUEUE_DEPTH) + INDEX_W'(new_entry));
  assign free_onehot = NUM_QUEUE_ENTRIES'(free_valid) << free_index;
  assign pick_queue = (NUM_ENTRIES'(pick_valid) << pick_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      draining_q <= '0;
      done_q <= '0;
    end else begin
      taken_q <= (taken_q & ~free_onehot) | new_onehot;
      draining_q <= (draining_q & ~free_onehot) | pick_queue;
      done_q <= rq_rd_done;
    end
  end

  always @(*) begin
    assume (rst_n == !first_q);
    if (link_valid && !link_err) assume ((new_onehot & taken_q) == '0);
    if (link_valid && link_err) assume (err_slot_free);
    if (free_valid) assume (draining_q[free_index]);
    assume ((rq_rd_done & ~(taken_q & ~new_onehot)) == '0);
    assume ((done_q & taken_q & ~free_onehot & ~rq_rd_done) == '0);
  end

endmodule
