// Simulation model of the ASAP7 fakeregfile_128x64 macro for gate-level runs.
module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output reg [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] memory[0:127];
  integer word;

  // An unknown write enable or address corrupts the whole array, so a netlist
  // that leaves reset with unknown RAM controls cannot pass.
  always @(posedge wclk) begin
    if (^wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < 128; word = word + 1) memory[word] <= {64{1'bx}};
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output holds between reads. A read of the word written in the same
  // clock returns the old data.
  always @(posedge rclk) begin
    if (^ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx)) rdata_out <= {64{1'bx}};
    else if (ren_in) rdata_out <= memory[raddr_in];
  end

endmodule
