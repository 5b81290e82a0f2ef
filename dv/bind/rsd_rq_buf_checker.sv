// Assertions on the data buffers of rsd_rq and on the drain and copy requests that reach them.
module rsd_rq_buf_checker (
    input logic clk,
    input logic rst_n,
    input logic axi_drain_valid,
    input logic rq_drain_grant,
    input logic rmw_copy_valid,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [1:0] rq_wdata_valid
);

  // R DRAIN PORT
  a_drain_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_drain_grant == (axi_drain_valid && !rmw_copy_valid));

  // WRITE DATA
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_wdata_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        sc_col_valid[slot] && sc_col_write[slot] |-> ##2 rq_wdata_valid[slot]);
    a_wdata_source :
    assert property (@(posedge clk) disable iff (!rst_n) rq_wdata_valid[slot] |-> $past(
        sc_col_valid[slot] && sc_col_write[slot], 2
    ));
  end

endmodule

// The drain and the RMW copy read entries of rsd_rq, so they are checked against its queue state.
module rsd_rq_request_checker #(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic axi_drain_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] axi_drain_entry,
    input logic [QUEUE_DEPTH-1:0] rq_rd_done,
    input logic rmw_copy_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_copy_rentry,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_copy_wentry,
    input logic [QUEUE_DEPTH-1:0] rq_rmw_done,
    input logic [QUEUE_DEPTH-1:0] wr_valid,
    input logic [QUEUE_DEPTH-1:0] wr_rmw_open
);

  a_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_drain_valid |-> rq_rd_done[axi_drain_entry]);
  a_copy_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_copy_valid |-> rq_rmw_done[rmw_copy_rentry] && wr_valid[rmw_copy_wentry] && wr_rmw_open[rmw_copy_wentry]);

endmodule

bind rsd_rq_buf rsd_rq_buf_checker u_rq_buf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .axi_drain_valid(axi_drain_valid),
    .rq_drain_grant(rq_drain_grant),
    .rmw_copy_valid(rmw_copy_valid),
    .sc_col_valid(sc_col_valid),
    .sc_col_write(sc_col_write),
    .rq_wdata_valid(rq_wdata_valid)
);

// The unit bench of rsd_rq has no rsd_pc and instantiates the request checker itself.
bind rsd_pc rsd_rq_request_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_rq_request_checker (
    .clk(clk),
    .rst_n(rst_n),
    .axi_drain_valid(axi_drain_valid),
    .axi_drain_entry(axi_drain_entry),
    .rq_rd_done(rq_rd_done),
    .rmw_copy_valid(rmw_copy_valid),
    .rmw_copy_rentry(rmw_copy_rentry),
    .rmw_copy_wentry(rmw_copy_wentry),
    .rq_rmw_done(rq_rmw_done),
    .wr_valid(u_rq.wr_valid),
    .wr_rmw_open(u_rq.u_wrent.rmw_open_q)
);
