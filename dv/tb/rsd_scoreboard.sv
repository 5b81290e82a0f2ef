`timescale 1ps / 1ps

module rsd_scoreboard #(
    parameter int ID_W = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ID_W-1:0] awid,
    input logic [    31:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            awvalid,
    input logic            awready,
    input logic [  1023:0] wdata,
    input logic [   127:0] wstrb,
    input logic            wlast,
    input logic            wvalid,
    input logic            wready,
    input logic [ID_W-1:0] bid,
    input logic [     1:0] bresp,
    input logic            bvalid,
    input logic            bready,
    input logic [ID_W-1:0] arid,
    input logic [    31:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            arvalid,
    input logic            arready,
    input logic [ID_W-1:0] rid,
    input logic [  1023:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            rvalid,
    input logic            rready
);

  import rsd_tb_pkg::*;
  import rsd_model_pkg::*;

  longint unsigned clock_count = 0;
  bit enabled = 1'b1;

  // Previous clock, for the stability rules of R and B.
  logic            r_stalled;
  logic [ID_W-1:0] r_stalled_id;
  logic [1023:0]   r_stalled_data;
  logic [1:0]      r_stalled_resp;
  logic            r_stalled_last;
  logic            b_stalled;
  logic [ID_W-1:0] b_stalled_id;
  logic [1:0]      b_stalled_resp;

  function automatic void report(string message);
    if (message.len() > 0) fail("scoreboard", message);
  endfunction

  // MODEL CALLS
  always @(posedge clk) begin
    clock_count++;
    if (rst_n && enabled) begin
      if (awvalid && awready) report(rsd_model_aw(int'(awid), awaddr, int'(awlen), int'(awsize), int'(awburst),
                                                  clock_count));
      if (wvalid && wready) report(rsd_model_w(wdata, wstrb, int'(wlast), clock_count));
      if (bvalid && bready) report(rsd_model_b(int'(bid), int'(bresp), clock_count));
      if (arvalid && arready) report(rsd_model_ar(int'(arid), araddr, int'(arlen), int'(arsize), int'(arburst),
                                                  clock_count));
      if (rvalid && rready) report(rsd_model_r(int'(rid), rdata, int'(rresp), int'(rlast), clock_count));
    end
  end

  // RESET
  // Sampled in mid-clock, because a test can assert reset in the timestep of a rising edge, before the
  // asynchronous reset has reached the DUT.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (awready === 1'b1 || wready === 1'b1 || arready === 1'b1)
        fail("scoreboard", $sformatf("AXI ready high during reset: AWREADY %b WREADY %b ARREADY %b", awready, wready,
                                     arready));
      if (rvalid === 1'b1 || bvalid === 1'b1) fail("scoreboard", "R or B valid during reset");
    end
  end

  // SLAVE HANDSHAKE RULES
  always @(posedge clk) begin
    if (!rst_n) begin
      r_stalled <= 1'b0;
      b_stalled <= 1'b0;
    end else begin
      if ($isunknown({awready, wready, arready, rvalid, bvalid}))
        fail("scoreboard", "AXI handshake signal unknown after reset");
      if (r_stalled && !(rvalid && rid == r_stalled_id && rdata == r_stalled_data && rresp == r_stalled_resp
                         && rlast == r_stalled_last))
        fail("scoreboard", "R changed while RVALID waited for RREADY");
      if (b_stalled && !(bvalid && bid == b_stalled_id && bresp == b_stalled_resp))
        fail("scoreboard", "B changed while BVALID waited for BREADY");
      r_stalled <= rvalid && !rready;
      r_stalled_id <= rid;
      r_stalled_data <= rdata;
      r_stalled_resp <= rresp;
      r_stalled_last <= rlast;
      b_stalled <= bvalid && !bready;
      b_stalled_id <= bid;
      b_stalled_resp <= bresp;
    end
  end

endmodule
