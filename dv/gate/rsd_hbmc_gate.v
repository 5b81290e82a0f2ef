// Gate-level stand-in for rsd_hbmc that runs the synthesized netlist at its one size.
module rsd_hbmc #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer AXI_ID_W = 8,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awregion,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_arregion,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    temperature,
    phy_row_valid,
    phy_row_cmd,
    phy_row_sid,
    phy_row_bg,
    phy_row_ba,
    phy_row_row,
    phy_row_mr,
    phy_row_value,
    phy_col_valid,
    phy_col_write,
    phy_col_ap,
    phy_col_sid,
    phy_col_bg,
    phy_col_ba,
    phy_col_col,
    phy_wdata_valid,
    phy_wdata,
    phy_rdata_valid,
    phy_rdata,
    phy_init_complete,
    phy_update_req,
    phy_update_ack,
    ctrl_update_req,
    ctrl_update_ack
);

  `include "rsd_defs.vh"

  localparam integer NUM_COL_PORTS = RSD_NUM_PC * RSD_NUM_SLOTS;  // index PC*2+SLOT

  input wire clk;
  input wire rst_n;

  // AXI4 WRITE ADDRESS
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [RSD_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [RSD_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [RSD_AXI_SIZE_W-1:0] s_axi_awsize;
  input wire [RSD_AXI_BURST_W-1:0] s_axi_awburst;
  input wire s_axi_awlock;
  // Cache, protection, QoS and region are ignored, as the specification states.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] s_axi_awcache;
  input wire [2:0] s_axi_awprot;
  input wire [3:0] s_axi_awqos;
  input wire [3:0] s_axi_awregion;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_awvalid;
  output wire s_axi_awready;

  // AXI4 WRITE DATA
  input wire [RSD_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [RSD_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  // AXI4 WRITE RESPONSE
  output wire [AXI_ID_W-1:0] s_axi_bid;
  output wire [RSD_AXI_RESP_W-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  // AXI4 READ ADDRESS
  input wire [AXI_ID_W-1:0] s_axi_arid;
  input wire [RSD_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [RSD_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [RSD_AXI_SIZE_W-1:0] s_axi_arsize;
  input wire [RSD_AXI_BURST_W-1:0] s_axi_arburst;
  input wire s_axi_arlock;
  // Cache, protection, QoS and region are ignored, as the specification states.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] s_axi_arcache;
  input wire [2:0] s_axi_arprot;
  input wire [3:0] s_axi_arqos;
  input wire [3:0] s_axi_arregion;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  // AXI4 READ DATA
  output wire [AXI_ID_W-1:0] s_axi_rid;
  output wire [RSD_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [RSD_AXI_RESP_W-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // APB4 REGISTERS
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [RSD_APB_ADDR_W-1:0] s_apb_paddr;
  input wire [RSD_APB_DATA_W-1:0] s_apb_pwdata;
  input wire [RSD_APB_DATA_W/8-1:0] s_apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_apb_pprot;  // ignored
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [RSD_APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;

  // SENSOR
  input wire [7:0] temperature;  // degrees C

  // PHY ROW SLOT, ONE PER PC
  output wire [RSD_NUM_PC-1:0] phy_row_valid;
  output wire [RSD_NUM_PC*RSD_ROW_CMD_W-1:0] phy_row_cmd;
  output wire [RSD_NUM_PC*RSD_SID_W-1:0] phy_row_sid;
  output wire [RSD_NUM_PC*RSD_BG_W-1:0] phy_row_bg;
  output wire [RSD_NUM_PC*RSD_BA_W-1:0] phy_row_ba;
  output wire [RSD_NUM_PC*ROW_W-1:0] phy_row_row;
  output wire [RSD_NUM_PC*RSD_MR_NUM_W-1:0] phy_row_mr;
  output wire [RSD_NUM_PC*RSD_MR_VALUE_W-1:0] phy_row_value;

  // PHY COLUMN SLOTS
  output wire [NUM_COL_PORTS-1:0] phy_col_valid;
  output wire [NUM_COL_PORTS-1:0] phy_col_write;
  output wire [NUM_COL_PORTS-1:0] phy_col_ap;
  output wire [NUM_COL_PORTS*RSD_SID_W-1:0] phy_col_sid;
  output wire [NUM_COL_PORTS*RSD_BG_W-1:0] phy_col_bg;
  output wire [NUM_COL_PORTS*RSD_BA_W-1:0] phy_col_ba;
  output wire [NUM_COL_PORTS*RSD_COL_W-1:0] phy_col_col;

  // PHY DATA
  output wire [NUM_COL_PORTS-1:0] phy_wdata_valid;
  output wire [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_wdata;
  input wire [NUM_COL_PORTS-1:0] phy_rdata_valid;
  input wire [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_rdata;

  // PHY CHANNEL CONTROL
  input wire phy_init_complete;
  input wire phy_update_req;
  output wire phy_update_ack;
  output wire ctrl_update_req;
  input wire ctrl_update_ack;

  // SIZE CHECK
  // The netlist is synthesized at one size, so a testbench built for another
  // size stops here instead of running a design that differs from its model.
  initial begin
    if (NUM_BANKS != `RSD_GATE_NUM_BANKS || QUEUE_DEPTH != `RSD_GATE_QUEUE_DEPTH ||
        AXI_ID_W != 8 || ROW_W != 15) begin
      $fatal(1, "the netlist is synthesized at %0d banks and depth %0d", `RSD_GATE_NUM_BANKS,
             `RSD_GATE_QUEUE_DEPTH);
    end
  end

  // NETLIST
  rsd_hbmc_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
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
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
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
      .s_apb_pprot(s_apb_pprot),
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

endmodule
