// AXI4 slave: address map, burst split, write packing and per-ID read reorder.
module rsd_axi #(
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
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    init_ready,
    cfg_mask_pc,
    cfg_mask_bg0,
    cfg_mask_bg1,
    cfg_mask_ba0,
    cfg_mask_ba1,
    axi_rd_valid,
    axi_rd_bank,
    axi_rd_row,
    axi_rd_chunk,
    axi_rd_mask,
    rq_rd_ready,
    rq_rd_entry,
    axi_wr_valid,
    axi_wr_bank,
    axi_wr_row,
    axi_wr_chunk,
    axi_wr_mask,
    axi_wr_strb,
    axi_wr_data,
    rq_wr_ready,
    rq_rd_done,
    axi_drain_valid,
    axi_drain_entry,
    rq_drain_grant,
    rq_drain_data,
    axi_free_valid,
    axi_free_entry,
    axi_decerr,
    axi_decerr_addr
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // AXI4 WRITE ADDRESS
  input wire [AXI_ID_W-1:0] s_axi_awid;
  input wire [RSD_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [RSD_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [RSD_AXI_SIZE_W-1:0] s_axi_awsize;
  input wire [RSD_AXI_BURST_W-1:0] s_axi_awburst;
  input wire s_axi_awlock;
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
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  // AXI4 READ DATA
  output wire [AXI_ID_W-1:0] s_axi_rid;
  output wire [RSD_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [RSD_AXI_RESP_W-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // CONTROL
  input wire init_ready;  // AXI channels accept only while set
  input wire [ROW_W-1:0] cfg_mask_pc;
  input wire [ROW_W-1:0] cfg_mask_bg0;
  input wire [ROW_W-1:0] cfg_mask_bg1;
  input wire [ROW_W-1:0] cfg_mask_ba0;
  input wire [ROW_W-1:0] cfg_mask_ba1;

  // READ CHUNK TO A PC QUEUE (fields shared, valid per PC)
  output wire [RSD_NUM_PC-1:0] axi_rd_valid;
  output wire [RSD_BANK_W-1:0] axi_rd_bank;
  output wire [ROW_W-1:0] axi_rd_row;
  output wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  output wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  input wire [RSD_NUM_PC-1:0] rq_rd_ready;
  input wire [RSD_NUM_PC*ENTRY_W-1:0] rq_rd_entry;

  // WRITE CHUNK TO A PC QUEUE (fields shared, valid per PC)
  output wire [RSD_NUM_PC-1:0] axi_wr_valid;
  output wire [RSD_BANK_W-1:0] axi_wr_bank;
  output wire [ROW_W-1:0] axi_wr_row;
  output wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  output wire [RSD_CHUNK_COLS-1:0] axi_wr_mask;
  output wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  output wire [RSD_AXI_DATA_W-1:0] axi_wr_data;
  input wire [RSD_NUM_PC-1:0] rq_wr_ready;

  // READ COMPLETION, DRAIN AND FREE
  input wire [RSD_NUM_PC*QUEUE_DEPTH-1:0] rq_rd_done;
  output wire [RSD_NUM_PC-1:0] axi_drain_valid;
  output wire [RSD_NUM_PC*ENTRY_W-1:0] axi_drain_entry;
  input wire [RSD_NUM_PC-1:0] rq_drain_grant;
  input wire [RSD_NUM_PC*RSD_AXI_DATA_W-1:0] rq_drain_data;
  output wire [RSD_NUM_PC-1:0] axi_free_valid;
  output wire [RSD_NUM_PC*ENTRY_W-1:0] axi_free_entry;

  // ERROR REPORT
  output wire axi_decerr;  // one-clock pulse per decode error
  output wire [RSD_AXI_ADDR_W-1:0] axi_decerr_addr;

endmodule
