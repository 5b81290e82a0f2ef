// Per-PC read-merge-write control for write columns with missing strobes.
module rsd_rmw #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    rq_wr_part,
    rq_wr_older,
    rmw_alloc_valid,
    rmw_alloc_wentry,
    rq_rmw_ready,
    rq_rmw_rentry,
    rq_rmw_done,
    rmw_copy_valid,
    rmw_copy_rentry,
    rmw_copy_wentry,
    rmw_busy,
    rmw_stat_start
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // PARTIAL WRITES FROM RSD_RQ
  input wire [QUEUE_DEPTH-1:0] rq_wr_part;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;

  // RMW READ ALLOCATION
  output wire rmw_alloc_valid;
  output wire [ENTRY_W-1:0] rmw_alloc_wentry;
  input wire rq_rmw_ready;
  input wire [ENTRY_W-1:0] rq_rmw_rentry;

  // FILL COPY
  input wire [QUEUE_DEPTH-1:0] rq_rmw_done;
  output wire rmw_copy_valid;
  output wire [ENTRY_W-1:0] rmw_copy_rentry;
  output wire [ENTRY_W-1:0] rmw_copy_wentry;

  // STATUS
  output wire rmw_busy;
  output wire rmw_stat_start;

endmodule
