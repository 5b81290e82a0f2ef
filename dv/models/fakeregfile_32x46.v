// Simulation model of the ASAP7 fakeregfile_32x46 macro for gate-level runs.
module fakeregfile_32x46 (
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
  input wire [4:0] raddr_in;
  output reg [45:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [4:0] waddr_in;
  input wire [45:0] wdata_in;
  input wire [45:0] wmask_in;

  reg [45:0] memory[0:31];
  integer word;

  // An unknown write enable or address corrupts the whole array, so a netlist
  // that leaves reset with unknown RAM controls cannot pass.
  always @(posedge wclk) begin
    if (^wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < 32; word = word + 1) memory[word] <= {46{1'bx}};
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output holds between reads. A read of the word written in the same
  // clock returns the old data.
  always @(posedge rclk) begin
    if (^ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx)) rdata_out <= {46{1'bx}};
    else if (ren_in) rdata_out <= memory[raddr_in];
  end

endmodule
