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

  // LEMMAS
  // These tie the design's lists to the shadow of the property module, so that k-induction closes.
  // They are assertions, checked like the properties.
  logic [NUM_ENTRIES-1:0] listed;
  logic [NUM_ENTRIES-1:0] lem_fields, lem_range, lem_succ, lem_unique, lem_wait;
  logic [NUM_IDS-1:0] lem_first, lem_tail;
  logic lem_stage, lem_err, lem_rr, lem_taken;

  assign listed = u_props.listed_q;

  function automatic logic [SEQ_W-1:0] place(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] served);
    place = seq - served;
  endfunction

  // Entries ahead of entry e in the round-robin order, which starts at the lowest entry above the
  // last pick, or at entry 0 when the last pick was the top entry.
  logic [INDEX_W-1:0] rr_start;

  always @(*) begin
    rr_start = '0;
    for (int j = NUM_ENTRIES - 1; j >= 0; j--) begin
      if (u_rob.rr_mask_q[j]) rr_start = INDEX_W'(j);
    end
  end

  function automatic logic [INDEX_W:0] ahead(input logic [INDEX_W-1:0] start, input integer e);
    ahead = (INDEX_W'(e) >= start) ? (INDEX_W + 1)'(INDEX_W'(e) - start) :
        (INDEX_W + 1)'(e) + (INDEX_W + 1)'(NUM_ENTRIES) - (INDEX_W + 1)'(start);
  endfunction

  always @(*) begin
    lem_stage = u_rob.link_valid_q != u_props.stage_valid_q ||
        (u_props.stage_valid_q && (u_rob.link_index_q != u_props.stage_index_q ||
         u_rob.link_id_q != u_props.stage_id_q || u_rob.link_beats_m1_q != u_props.stage_beats_q ||
         u_rob.link_last_q != u_props.stage_last_q || 32'(u_props.stage_index_q) >= NUM_ENTRIES ||
         listed[u_props.stage_index_q]));
    lem_err = u_rob.err_busy_q != u_props.err_taken_q;
    lem_rr = 1'b0;
    for (int e = 0; e + 1 < NUM_ENTRIES; e++) begin
      if (u_rob.rr_mask_q[e] && !u_rob.rr_mask_q[e+1]) lem_rr = 1'b1;
    end
    lem_taken = (draining_q & ~taken_q) != '0;
    for (int e = 0; e < NUM_QUEUE_ENTRIES; e++) begin
      if (listed[e] && (!taken_q[e] || draining_q[e])) lem_taken = 1'b1;
    end
    for (int slot = 0; slot < 4; slot++) begin
      if (listed[NUM_QUEUE_ENTRIES+slot] && !u_props.err_taken_q[slot]) lem_taken = 1'b1;
    end
    if (u_props.stage_valid_q) begin
      if (u_props.stage_index_q < INDEX_W'(NUM_QUEUE_ENTRIES)) begin
        if (!taken_q[u_props.stage_index_q] || draining_q[u_props.stage_index_q]) lem_taken = 1'b1;
      end else begin
        if (!u_props.err_taken_q[u_props.stage_index_q-INDEX_W'(NUM_QUEUE_ENTRIES)]) lem_taken = 1'b1;
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [AXI_ID_W-1:0] id;
      logic [SEQ_W-1:0] seq;
      logic [INDEX_W-1:0] next;
      id = u_props.id_q[e];
      seq = u_props.seq_q[e];
      next = u_rob.succ_q[e];
      lem_fields[e] = listed[e] && (u_rob.entry_id_q[e] != id || u_rob.entry_beats_m1_q[e] != u_props.beats_q[e] ||
          u_rob.entry_last_q[e] != u_props.last_q[e]);
      lem_range[e] = listed[e] && place(seq, u_props.served_q[id]) >=
          place(u_props.linked_q[id], u_props.served_q[id]);
      lem_succ[e] = listed[e] && (u_rob.succ_valid_q[e] != (seq + 1'b1 != u_props.linked_q[id]) ||
          (u_rob.succ_valid_q[e] && (32'(next) >= NUM_ENTRIES || !listed[next] || u_props.id_q[next] != id ||
           u_props.seq_q[next] != seq + 1'b1)));
      lem_unique[e] = 1'b0;
      for (int f = 0; f < NUM_ENTRIES; f++) begin
        if (f != e && listed[e] && listed[f] && u_props.id_q[f] == id && u_props.seq_q[f] == seq)
          lem_unique[e] = 1'b1;
      end
      lem_wait[e] = u_props.wait_q[e] != 0 &&
          8'(u_props.wait_q[e]) + 8'(ahead(rr_start, e)) > 8'(NUM_ENTRIES - 1);
    end

    for (int id = 0; id < NUM_IDS; id++) begin
      logic first;
      logic [INDEX_W-1:0] tail;
      first = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (listed[e] && u_props.id_q[e] == AXI_ID_W'(id) && u_props.seq_q[e] == u_props.served_q[id])
          first = 1'b1;
      end
      tail = u_rob.tail_q[id];
      lem_first[id] = first != (u_props.linked_q[id] != u_props.served_q[id]);
      lem_tail[id] = u_rob.tail_valid_q[id] != (u_props.linked_q[id] != u_props.served_q[id]) ||
          (u_rob.tail_valid_q[id] && (32'(tail) >= NUM_ENTRIES || !listed[tail] ||
           u_props.id_q[tail] != AXI_ID_W'(id) ||
           u_props.seq_q[tail] + 1'b1 != u_props.linked_q[id]));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      l_stage : assert (!lem_stage);
      l_err : assert (!lem_err);
      l_rr : assert (!lem_rr);
      l_taken : assert (!lem_taken);
      l_fields : assert (lem_fields == '0);
      l_range : assert (lem_range == '0);
      l_succ : assert (lem_succ == '0);
      l_unique : assert (lem_unique == '0);
      l_wait : assert (lem_wait == '0);
      l_first : assert (lem_first == '0);
      l_tail : assert (lem_tail == '0);
    end
  end

endmodule
