module rsd_rmw_checker #(
    parameter integer QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] rq_wr_part,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic rmw_alloc_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_alloc_wentry,
    input logic rq_rmw_ready,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rmw_rentry,
    input logic [QUEUE_DEPTH-1:0] rq_rmw_done,
    input logic rmw_copy_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_copy_rentry,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_copy_wentry,
    input logic rmw_busy,
    input logic rmw_stat_start
);

  localparam integer QD = QUEUE_DEPTH;
  localparam integer ENTRY_W = $clog2(QD);

  // SHADOW RECORDS
  logic shadow_valid[QD];
  logic [ENTRY_W-1:0] shadow_wentry[QD];
  logic [QD-1:0] shadow_held;  // write entries with a record
  logic alloc_take;

  assign alloc_take = rmw_alloc_valid && rq_rmw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < QD; r++) begin
        shadow_valid[r]  <= 1'b0;
        shadow_wentry[r] <= '0;
      end
      shadow_held <= '0;
    end else begin
      if (rmw_copy_valid) begin
        shadow_valid[rmw_copy_rentry] <= 1'b0;
        shadow_held[rmw_copy_wentry]  <= 1'b0;
      end
      if (alloc_take) begin
        shadow_valid[rq_rmw_rentry]   <= 1'b1;
        shadow_wentry[rq_rmw_rentry]  <= rmw_alloc_wentry;
        shadow_held[rmw_alloc_wentry] <= 1'b1;
      end
    end
  end

  // ELIGIBLE WRITES OF THE LAST CLOCK
  // Partial writes without a record after the last clock's handshake, and
  // the age matrix of that clock.
  logic [QD-1:0] eligible_q;
  logic [QD*QD-1:0] older_q;
  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
      older_q <= '0;
      past_valid <= 1'b0;
    end else begin
      eligible_q <= rq_wr_part & ~shadow_held & ~(QD'(alloc_take) << rmw_alloc_wentry);
      older_q <= rq_wr_older;
      past_valid <= 1'b1;
    end
  end

  // ALLOCATION
  a_one_record_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !shadow_held[rmw_alloc_wentry]);

  a_read_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !shadow_valid[rq_rmw_rentry]);

  a_alloc_partial :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_alloc_valid |-> rq_wr_part[rmw_alloc_wentry]);

  a_alloc_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_alloc_valid |->
                   past_valid && eligible_q[rmw_alloc_wentry] &&
                   !(|(eligible_q & older_q[rmw_alloc_wentry*QD+:QD])));

  a_stat_start :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_stat_start == alloc_take);

  // COPY
  a_copy_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_copy_valid |->
                   shadow_valid[rmw_copy_rentry] && shadow_wentry[rmw_copy_rentry] == rmw_copy_wentry &&
                   rq_rmw_done[rmw_copy_rentry]);

  a_copy_before_realloc :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_copy_valid && alloc_take |->
                   rq_rmw_rentry != rmw_copy_rentry || !shadow_valid[rq_rmw_rentry]);

  // rsd_rq marks the columns whole in the copy's clock.
  a_part_clears_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_copy_valid |=> !rq_wr_part[$past(
      rmw_copy_wentry
  )]);

  // STATUS
  logic any_record;
  always_comb begin
    any_record = 1'b0;
    for (int r = 0; r < QD; r++) any_record = any_record || shadow_valid[r];
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) any_record |-> rmw_busy);

endmodule

bind rsd_rmw rsd_rmw_checker #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_rsd_rmw_checker (.*);
