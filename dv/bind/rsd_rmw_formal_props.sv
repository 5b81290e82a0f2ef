// Allocation order, record and copy checks for rsd_rmw.
module rsd_rmw_formal_props #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer COPY_BOUND = QUEUE_DEPTH  // clocks from a done RMW read to its copy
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
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_copy_wentry
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer WAIT_W = $clog2(COPY_BOUND + 2);

  // RECORD SHADOW
  logic alloc_take;
  logic [QUEUE_DEPTH-1:0] alloc_write, alloc_read, copy_write, copy_read;
  logic [QUEUE_DEPTH-1:0] write_open_q;  // write entry has an RMW read
  logic [QUEUE_DEPTH-1:0] read_busy_q;  // read entry holds an RMW read
  logic [ENTRY_W-1:0] read_write_q[QUEUE_DEPTH];

  assign alloc_take = rmw_alloc_valid && rq_rmw_ready;
  assign alloc_write = QUEUE_DEPTH'(alloc_take) << rmw_alloc_wentry;
  assign alloc_read = QUEUE_DEPTH'(alloc_take) << rq_rmw_rentry;
  assign copy_write = QUEUE_DEPTH'(rmw_copy_valid) << rmw_copy_wentry;
  assign copy_read = QUEUE_DEPTH'(rmw_copy_valid) << rmw_copy_rentry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= '0;
      read_busy_q <= '0;
      for (int r = 0; r < QUEUE_DEPTH; r++) read_write_q[r] <= '0;
    end else begin
      write_open_q <= (write_open_q & ~copy_write) | alloc_write;
      read_busy_q <= (read_busy_q & ~copy_read) | alloc_read;
      if (alloc_take) read_write_q[rq_rmw_rentry] <= rmw_alloc_wentry;
    end
  end

  // WAIT FOR THE COPY
  logic [WAIT_W-1:0] wait_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] wait_over;

  genvar r;
  generate
    for (r = 0; r < QUEUE_DEPTH; r = r + 1) begin : g_wait
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[r] <= '0;
        end else if (!read_busy_q[r] || !rq_rmw_done[r] || copy_read[r]) begin
          wait_q[r] <= '0;
        end else if (wait_q[r] <= WAIT_W'(COPY_BOUND)) begin
          wait_q[r] <= wait_q[r] + 1'b1;
        end
      end
      assign wait_over[r] = wait_q[r] > WAIT_W'(COPY_BOUND);
    end
  endgenerate

  // RULES
  logic [QUEUE_DEPTH-1:0] older_open;
  logic bad_alloc_oldest, bad_alloc_twice, bad_copy_record, bad_copy_wait;

  assign older_open = rq_wr_part & ~write_open_q &
      rq_wr_older[rmw_alloc_wentry*QUEUE_DEPTH+:QUEUE_DEPTH];

  // An allocation goes to a partial write with no RMW read, and no older
  // one is left waiting.
  assign bad_alloc_oldest = alloc_take && (!rq_wr_part[rmw_alloc_wentry] || (|older_open));
  assign bad_alloc_twice = alloc_take && write_open_q[rmw_alloc_wentry];
  assign bad_copy_record = rmw_copy_valid && (!read_busy_q[rmw_copy_rentry] ||
      !rq_rmw_done[rmw_copy_rentry] || read_write_q[rmw_copy_rentry] != rmw_copy_wentry);
  assign bad_copy_wait = |wait_over;

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_alloc_oldest : assert (!bad_alloc_oldest);
      a_alloc_twice : assert (!bad_alloc_twice);
      a_copy_record : assert (!bad_copy_record);
      a_copy_wait : assert (!bad_copy_wait);
    end
  end
`else
  a_alloc_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_alloc_oldest);
  a_alloc_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_alloc_twice);
  a_copy_record :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_copy_record);
  a_copy_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_copy_wait);
`endif

endmodule

`ifndef FORMAL
bind rsd_rmw rsd_rmw_formal_props #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_rsd_rmw_formal_props (.*);
`endif
