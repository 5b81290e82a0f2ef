// Write response queue that returns B in AW order.
module rsd_axi_bresp #(
    parameter integer AXI_ID_W = 8,
    parameter integer DEPTH = 64
) (
    clk,
    rst_n,
    resp_valid,
    resp_id,
    resp_err,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready
);

  `include "rsd_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire resp_valid;
  input wire [AXI_ID_W-1:0] resp_id;
  input wire resp_err;
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [RSD_AXI_RESP_W-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  reg [AXI_ID_W-1:0] id_q[0:DEPTH-1];
  reg [DEPTH-1:0] err_q;
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [PTR_W:0] resp_count_q;

  wire pop;
  integer slot;

  assign pop = s_axi_bvalid && s_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {PTR_W{1'b0}};
      tail_q <= {PTR_W{1'b0}};
      resp_count_q <= {(PTR_W + 1) {1'b0}};
      err_q <= {DEPTH{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        id_q[slot] <= {AXI_ID_W{1'b0}};
      end
    end else begin
      if (resp_valid) begin
        tail_q <= tail_q + 1'b1;
        id_q[tail_q] <= resp_id;
        err_q[tail_q] <= resp_err;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      resp_count_q <= resp_count_q + {{PTR_W{1'b0}}, resp_valid} - {{PTR_W{1'b0}}, pop};
    end
  end

  assign s_axi_bvalid = (resp_count_q != {(PTR_W + 1) {1'b0}});
  assign s_axi_bid = id_q[head_q];
  assign s_axi_bresp = err_q[head_q] ? RSD_RESP_DECERR : RSD_RESP_OKAY;

endmodule
