// Decode error reporter that pulses once per failing read or write burst.
module rsd_axi_decerr (
    clk,
    rst_n,
    rd_valid,
    rd_addr,
    rd_busy,
    wr_valid,
    wr_addr,
    wr_busy,
    axi_decerr,
    axi_decerr_addr
);

  `include "rsd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire [RSD_AXI_ADDR_W-1:0] rd_addr;
  output wire rd_busy;
  input wire wr_valid;
  input wire [RSD_AXI_ADDR_W-1:0] wr_addr;
  output wire wr_busy;
  output reg axi_decerr;
  output reg [RSD_AXI_ADDR_W-1:0] axi_decerr_addr;

  reg rd_pending_q;
  reg [RSD_AXI_ADDR_W-1:0] rd_addr_q;
  reg wr_pending_q;
  reg [RSD_AXI_ADDR_W-1:0] wr_addr_q;
  reg write_turn_q;  // write goes first when both wait

  wire send_rd;
  wire send_wr;

  assign send_rd = rd_pending_q && (!wr_pending_q || !write_turn_q);
  assign send_wr = wr_pending_q && !send_rd;
  assign rd_busy = rd_pending_q;
  assign wr_busy = wr_pending_q;

  // PENDING EVENTS
  // A side raises a new event only while its register is empty, so nothing is overwritten.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_addr_q <= {RSD_AXI_ADDR_W{1'b0}};
      wr_pending_q <= 1'b0;
      wr_addr_q <= {RSD_AXI_ADDR_W{1'b0}};
      write_turn_q <= 1'b0;
    end else begin
      if (rd_valid) begin
        rd_pending_q <= 1'b1;
        rd_addr_q <= rd_addr;
      end else if (send_rd) begin
        rd_pending_q <= 1'b0;
      end
      if (wr_valid) begin
        wr_pending_q <= 1'b1;
        wr_addr_q <= wr_addr;
      end else if (send_wr) begin
        wr_pending_q <= 1'b0;
      end
      if (send_rd || send_wr) begin
        write_turn_q <= send_rd;
      end
    end
  end

  // REPORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_decerr <= 1'b0;
      axi_decerr_addr <= {RSD_AXI_ADDR_W{1'b0}};
    end else begin
      axi_decerr <= send_rd || send_wr;
      if (send_rd) begin
        axi_decerr_addr <= rd_addr_q;
      end else if (send_wr) begin
        axi_decerr_addr <= wr_addr_q;
      end
    end
  end

endmodule
