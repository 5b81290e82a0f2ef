// Age bound of every queue entry of rsd_rq, counted independently of its age counters.
module rsd_age_formal_props #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer CAP_W = 14,
    parameter integer SERVICE_TIME = 0  // least cap the bound holds for, 0 takes RSD_SERVICE_TIME
) (
    input logic clk,
    input logic rst_n,
    input logic [CAP_W-1:0] cfg_age_cap,
    input logic pc_age_hold,
    input logic rd_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rd_entry,
    input logic rmw_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rmw_rentry,
    input logic wr_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] wr_entry,
    input logic [QUEUE_DEPTH-1:0] rd_valid,
    input logic [QUEUE_DEPTH*4-1:0] rd_pend,
    input logic [QUEUE_DEPTH-1:0] wr_valid,
    input logic [QUEUE_DEPTH*4-1:0] wr_pend
);

  `include "rsd_defs.vh"
  `include "rsd_regs.vh"

  localparam integer COLS = 4;
  localparam integer BOUND_CAP = (SERVICE_TIME != 0) ? SERVICE_TIME : RSD_SERVICE_TIME;

  // WAIT COUNTS
  // A wait counts the clocks after the acceptance clock that are not held, and stops at the cap.
  // An entry that waits through a clock with a cap below the service time is left out, because a
  // test may lower the cap on purpose to raise the error bit.
  logic bound_holds;
  logic [QUEUE_DEPTH-1:0] rd_alloc, wr_alloc;
  logic [CAP_W-1:0] rd_wait_q[QUEUE_DEPTH];
  logic [CAP_W-1:0] wr_wait_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] rd_exempt_q, wr_exempt_q;
  logic [QUEUE_DEPTH-1:0] rd_over, wr_over;

  assign bound_holds = 32'(cfg_age_cap) >= 32'(BOUND_CAP);
  assign rd_alloc = (QUEUE_DEPTH'(rd_take) << rq_rd_entry) | (QUEUE_DEPTH'(rmw_take) << rq_rmw_rentry);
  assign wr_alloc = QUEUE_DEPTH'(wr_take) << wr_entry;

  genvar e;
  generate
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin : g_wait
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_wait_q[e]   <= '0;
          wr_wait_q[e]   <= '0;
          rd_exempt_q[e] <= 1'b0;
          wr_exempt_q[e] <= 1'b0;
        end else begin
          if (rd_alloc[e]) rd_wait_q[e] <= '0;
          else if (rd_valid[e] && !pc_age_hold && rd_wait_q[e] < cfg_age_cap) rd_wait_q[e] <= rd_wait_q[e] + 1'b1;
          if (wr_alloc[e]) wr_wait_q[e] <= '0;
          else if (wr_valid[e] && !pc_age_hold && wr_wait_q[e] < cfg_age_cap) wr_wait_q[e] <= wr_wait_q[e] + 1'b1;
          if (!bound_holds) rd_exempt_q[e] <= 1'b1;
          else if (rd_alloc[e]) rd_exempt_q[e] <= 1'b0;
          if (!bound_holds) wr_exempt_q[e] <= 1'b1;
          else if (wr_alloc[e]) wr_exempt_q[e] <= 1'b0;
        end
      end

      assign rd_over[e] = bound_holds && !rd_exempt_q[e] && rd_valid[e] && (|rd_pend[e*COLS+:COLS]) &&
          rd_wait_q[e] >= cfg_age_cap;
      assign wr_over[e] = bound_holds && !wr_exempt_q[e] && wr_valid[e] && (|wr_pend[e*COLS+:COLS]) &&
          wr_wait_q[e] >= cfg_age_cap;
    end
  endgenerate

  // PROPERTIES
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_read_age : assert (rd_over == '0);
      a_write_age : assert (wr_over == '0);
    end
  end
`else
  a_read_age :
  assert property (@(posedge clk) disable iff (!rst_n) rd_over == '0);
  a_write_age :
  assert property (@(posedge clk) disable iff (!rst_n) wr_over == '0);
`endif

endmodule

`ifndef FORMAL
bind rsd_rq rsd_age_formal_props #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CAP_W(RSD_AGE_W)
) u_rsd_age_formal_props (
    .*
);
`endif
