// Reset of the synthesized netlist from an unknown state, with idle inputs.
`timescale 1ps / 1ps

module tb_reset_x;

  `include "rsd_defs.vh"

  localparam integer NUM_BANKS = `RSD_GATE_NUM_BANKS;
  localparam integer QUEUE_DEPTH = `RSD_GATE_QUEUE_DEPTH;
  localparam integer AXI_ID_W = 8;
  localparam integer ROW_W = 15;
  localparam integer NUM_COL_PORTS = RSD_NUM_PC * RSD_NUM_SLOTS;
  localparam integer CLOCK_PS = 2500;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 200;

  // CLOCK AND RESET
  reg clk;
  reg rst_n;
  integer cycle;
  integer failures;

  initial clk = 1'b0;
  always #(CLOCK_PS / 2) clk = ~clk;

  // IDLE INPUTS
  reg [AXI_ID_W-1:0] s_axi_awid;
  reg [RSD_AXI_ADDR_W-1:0] s_axi_awaddr;
  reg [RSD_AXI_LEN_W-1:0] s_axi_awlen;
  reg [RSD_AXI_SIZE_W-1:0] s_axi_awsize;
  reg [RSD_AXI_BURST_W-1:0] s_axi_awburst;
  reg s_axi_awlock;
  reg s_axi_awvalid;
  reg [RSD_AXI_DATA_W-1:0] s_axi_wdata;
  reg [RSD_AXI_STRB_W-1:0] s_axi_wstrb;
  reg s_axi_wlast;
  reg s_axi_wvalid;
  reg s_axi_bready;
  reg [AXI_ID_W-1:0] s_axi_arid;
  reg [RSD_AXI_ADDR_W-1:0] s_axi_araddr;
  reg [RSD_AXI_LEN_W-1:0] s_axi_arlen;
  reg [RSD_AXI_SIZE_W-1:0] s_axi_arsize;
  reg [RSD_AXI_BURST_W-1:0] s_axi_arburst;
  reg s_axi_arlock;
  reg s_axi_arvalid;
  reg s_axi_rready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [RSD_APB_ADDR_W-1:0] s_apb_paddr;
  reg [RSD_APB_DATA_W-1:0] s_apb_pwdata;
  reg [RSD_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg [7:0] temperature;
  reg [NUM_COL_PORTS-1:0] phy_rdata_valid;
  reg [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_rdata;
  reg phy_init_complete;
  reg phy_update_req;
  reg ctrl_update_ack;

  initial begin
    s_axi_awid = 0;
    s_axi_awaddr = 0;
    s_axi_awlen = 0;
    s_axi_awsize = 0;
    s_axi_awburst = 0;
    s_axi_awlock = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wdata = 0;
    s_axi_wstrb = 0;
    s_axi_wlast = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b1;
    s_axi_arid = 0;
    s_axi_araddr = 0;
    s_axi_arlen = 0;
    s_axi_arsize = 0;
    s_axi_arburst = 0;
    s_axi_arlock = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_rready = 1'b1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 0;
    temperature = 8'd45;
    phy_rdata_valid = 0;
    phy_rdata = 0;
    phy_init_complete = 1'b1;
    phy_update_req = 1'b0;
    ctrl_update_ack = 1'b0;
  end

  // OUTPUTS
  wire s_axi_awready;
  wire s_axi_wready;
  wire [AXI_ID_W-1:0] s_axi_bid;
  wire [RSD_AXI_RESP_W-1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire [AXI_ID_W-1:0] s_axi_rid;
  wire [RSD_AXI_DATA_W-1:0] s_axi_rdata;
  wire [RSD_AXI_RESP_W-1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire [RSD_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire [RSD_NUM_PC-1:0] phy_row_valid;
  wire [RSD_NUM_PC*RSD_ROW_CMD_W-1:0] phy_row_cmd;
  wire [RSD_NUM_PC*RSD_SID_W-1:0] phy_row_sid;
  wire [RSD_NUM_PC*RSD_BG_W-1:0] phy_row_bg;
  wire [RSD_NUM_PC*RSD_BA_W-1:0] phy_row_ba;
  wire [RSD_NUM_PC*ROW_W-1:0] phy_row_row;
  wire [RSD_NUM_PC*RSD_MR_NUM_W-1:0] phy_row_mr;
  wire [RSD_NUM_PC*RSD_MR_VALUE_W-1:0] phy_row_value;
  wire [NUM_COL_PORTS-1:0] phy_col_valid;
  wire [NUM_COL_PORTS-1:0] phy_col_write;
  wire [NUM_COL_PORTS-1:0] phy_col_ap;
  wire [NUM_COL_PORTS*RSD_SID_W-1:0] phy_col_sid;
  wire [NUM_COL_PORTS*RSD_BG_W-1:0] phy_col_bg;
  wire [NUM_COL_PORTS*RSD_BA_W-1:0] phy_col_ba;
  wire [NUM_COL_PORTS*RSD_COL_W-1:0] phy_col_col;
  wire [NUM_COL_PORTS-1:0] phy_wdata_valid;
  wire [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_wdata;
  wire phy_update_ack;
  wire ctrl_update_req;

  // DESIGN
  rsd_hbmc #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W(AXI_ID_W),
      .ROW_W(ROW_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .temperature(temperature),
      .phy_row_valid(phy_row_valid),
      .phy_row_cmd(phy_row_cmd),
      .phy_row_sid(phy_row_sid),
      .phy_row_bg(phy_row_bg),
      .phy_row_ba(phy_row_ba),
      .phy_row_row(phy_row_row),
      .phy_row_mr(phy_row_mr),
      .phy_row_value(phy_row_value),
      .phy_col_valid(phy_col_valid),
      .phy_col_write(phy_col_write),
      .phy_col_ap(phy_col_ap),
      .phy_col_sid(phy_col_sid),
      .phy_col_bg(phy_col_bg),
      .phy_col_ba(phy_col_ba),
      .phy_col_col(phy_col_col),
      .phy_wdata_valid(phy_wdata_valid),
      .phy_wdata(phy_wdata),
      .phy_rdata_valid(phy_rdata_valid),
      .phy_rdata(phy_rdata),
      .phy_init_complete(phy_init_complete),
      .phy_update_req(phy_update_req),
      .phy_update_ack(phy_update_ack),
      .ctrl_update_req(ctrl_update_req),
      .ctrl_update_ack(ctrl_update_ack)
  );

  // CONTROL OUTPUT CHECK
  task check_known;
    input [8*24-1:0] name;
    input [63:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          if (failures < 20) begin
            $display("FAIL cycle %0d: %0s[%0d] is %b", cycle, name, bit_index, value[bit_index]);
          end
          failures = failures + 1;
        end
      end
    end
  endtask

  task check_controls;
    begin
      check_known("s_axi_awready", s_axi_awready, 1);
      check_known("s_axi_wready", s_axi_wready, 1);
      check_known("s_axi_bvalid", s_axi_bvalid, 1);
      check_known("s_axi_arready", s_axi_arready, 1);
      check_known("s_axi_rvalid", s_axi_rvalid, 1);
      check_known("s_apb_pready", s_apb_pready, 1);
      check_known("s_apb_pslverr", s_apb_pslverr, 1);
      check_known("irq", irq, 1);
      check_known("phy_row_valid", phy_row_valid, RSD_NUM_PC);
      check_known("phy_row_cmd", phy_row_cmd, RSD_NUM_PC * RSD_ROW_CMD_W);
      check_known("phy_col_valid", phy_col_valid, NUM_COL_PORTS);
      check_known("phy_col_write", phy_col_write, NUM_COL_PORTS);
      check_known("phy_col_ap", phy_col_ap, NUM_COL_PORTS);
      check_known("phy_wdata_valid", phy_wdata_valid, NUM_COL_PORTS);
      check_known("phy_update_ack", phy_update_ack, 1);
      check_known("ctrl_update_req", ctrl_update_req, 1);
    end
  endtask

  // SEQUENCE
  // Every flop starts unknown. The reset is asserted from the first clock, and
  // the outputs are checked from the second clock of reset until CHECK_CYCLES
  // after its release, between clock edges.
  initial begin
    failures = 0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      if (cycle >= 2) check_controls;
    end
    if (failures == 0) begin
      $display("RESET X PASSED: every control output known from reset to %0d clocks after it",
               CHECK_CYCLES);
    end else begin
      $display("RESET X FAILED: %0d unknown control output bits", failures);
    end
    $finish;
  end

endmodule
