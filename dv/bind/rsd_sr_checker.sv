module rsd_sr_checker #(
    parameter integer NUM_PC = 2,
    parameter integer CMD_W = 3,
    parameter logic [2:0] CMD_SRE = 3'd6
) (
    input logic clk,
    input logic rst_n,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic s_axi_rlast,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [NUM_PC-1:0] phy_row_valid,
    input logic [NUM_PC*CMD_W-1:0] phy_row_cmd
);

  // OUTSTANDING AT THE PORT
  // In clock t, open_q counts the requests still open after the transfers of clock t - 1 and
  // open_before_q those still open after clock t - 2.
  int unsigned open_q;
  int unsigned open_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 0;
      open_before_q <= 0;
    end else begin
      open_q <= open_q + 32'(s_axi_arvalid && s_axi_arready) + 32'(s_axi_awvalid && s_axi_awready)
          - 32'(s_axi_rvalid && s_axi_rready && s_axi_rlast) - 32'(s_axi_bvalid && s_axi_bready);
      open_before_q <= open_q;
    end
  end

  // SRE AGAINST EARLIER REQUESTS
  // An SRE in clock t finds every request handshaked in clock t - 2 or earlier complete,
  // whichever PC it addressed.
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    wire sre = phy_row_valid[pc] && phy_row_cmd[pc*CMD_W+:CMD_W] == CMD_SRE;

    sre_after_requests :
    assert property (@(posedge clk) disable iff (!rst_n) sre |-> open_before_q == 0)
    else $error("SRE on PC%0d with %0d requests handshaked two clocks before still open", pc,
                open_before_q);
  end

endmodule

bind rsd_hbmc rsd_sr_checker #(
    .NUM_PC(RSD_NUM_PC),
    .CMD_W(RSD_ROW_CMD_W),
    .CMD_SRE(RSD_CMD_SRE)
) u_rsd_sr_checker (.*);
