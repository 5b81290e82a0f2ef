// Outstanding read and write limits behind ARREADY and AWREADY.
module rsd_axi_limit (
    clk,
    rst_n,
    init_ready,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    ar_accept,
    aw_accept,
    axi_outstanding
);

  `include "rsd_defs.vh"

  localparam integer RD_COUNT_W = $clog2(RSD_MAX_READS) + 1;
  localparam integer WR_COUNT_W = $clog2(RSD_MAX_WRITES) + 1;

  input wire clk;
  input wire rst_n;
  input wire init_ready;

  // AXI4 HANDSHAKES
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire s_axi_rlast;
  input wire s_axi_rvalid;
  input wire s_axi_rready;

  // QUEUE PUSH AND SELF-REFRESH ENTRY
  output wire ar_accept;
  output wire aw_accept;
  output wire axi_outstanding;  // a read or write is between its handshake and its response

  // OUTSTANDING LIMITS
  reg [RD_COUNT_W-1:0] reads_q;  // AR handshake to last R beat
  reg [WR_COUNT_W-1:0] writes_q;  // AW handshake to B
  reg arready_q;
  reg awready_q;
  reg outstanding_q;

  wire r_last_beat;
  wire b_beat;
  wire [RD_COUNT_W-1:0] reads_next;
  wire [WR_COUNT_W-1:0] writes_next;

  assign s_axi_arready = arready_q && init_ready;
  assign s_axi_awready = awready_q && init_ready;
  assign ar_accept = s_axi_arvalid && s_axi_arready;
  assign aw_accept = s_axi_awvalid && s_axi_awready;
  assign r_last_beat = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  assign b_beat = s_axi_bvalid && s_axi_bready;
  assign reads_next = reads_q + {{(RD_COUNT_W - 1) {1'b0}}, ar_accept}
      - {{(RD_COUNT_W - 1) {1'b0}}, r_last_beat};
  assign writes_next = writes_q + {{(WR_COUNT_W - 1) {1'b0}}, aw_accept}
      - {{(WR_COUNT_W - 1) {1'b0}}, b_beat};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= {RD_COUNT_W{1'b0}};
      writes_q <= {WR_COUNT_W{1'b0}};
      arready_q <= 1'b0;
      awready_q <= 1'b0;
      outstanding_q <= 1'b0;
    end else begin
      reads_q <= reads_next;
      writes_q <= writes_next;
      arready_q <= (reads_next < RSD_MAX_READS[RD_COUNT_W-1:0]);
      awready_q <= (writes_next < RSD_MAX_WRITES[WR_COUNT_W-1:0]);
      outstanding_q <= reads_next != {RD_COUNT_W{1'b0}} || writes_next != {WR_COUNT_W{1'b0}};
    end
  end

  assign axi_outstanding = outstanding_q;

endmodule
