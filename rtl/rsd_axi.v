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
    axi_decerr_addr,
    axi_outstanding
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

  // SELF-REFRESH ENTRY
  output wire axi_outstanding;  // a read or write is between its handshake and its response

  localparam integer CMD_W = AXI_ID_W + RSD_AXI_ADDR_W + RSD_AXI_LEN_W + RSD_AXI_SIZE_W
      + RSD_AXI_BURST_W;
  localparam integer NUM_ENTRIES = RSD_NUM_PC * QUEUE_DEPTH + 4;
  localparam integer INDEX_W = $clog2(NUM_ENTRIES);

  // Exclusive accesses get OKAY and a W burst ends on its AWLEN count, so the lock bits and
  // WLAST are not used. The bound checker compares WLAST with the count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = s_axi_awlock ^ s_axi_arlock ^ s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTSTANDING LIMITS
  wire ar_accept;
  wire aw_accept;

  rsd_axi_limit u_limit (
      .clk(clk),
      .rst_n(rst_n),
      .init_ready(init_ready),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .ar_accept(ar_accept),
      .aw_accept(aw_accept),
      .axi_outstanding(axi_outstanding)
  );

  // REQUEST QUEUES
  wire ar_valid;
  wire ar_ready;
  wire [CMD_W-1:0] ar_cmd;
  wire aw_valid;
  wire aw_ready;
  wire [CMD_W-1:0] aw_cmd;

  rsd_axi_fifo #(
      .DEPTH(RSD_MAX_READS),
      .WIDTH(CMD_W)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ar_accept),
      .push_data({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}),
      .pop_valid(ar_valid),
      .pop_ready(ar_ready),
      .pop_data(ar_cmd)
  );

  rsd_axi_fifo #(
      .DEPTH(RSD_MAX_WRITES),
      .WIDTH(CMD_W)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(aw_accept),
      .push_data({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}),
      .pop_valid(aw_valid),
      .pop_ready(aw_ready),
      .pop_data(aw_cmd)
  );

  // READ SPLIT
  wire err_slot_free;
  wire rd_report_busy;
  wire rd_report_valid;
  wire [RSD_AXI_ADDR_W-1:0] rd_report_addr;
  wire link_valid;
  wire link_pc;
  wire link_err;
  wire [AXI_ID_W-1:0] link_id;
  wire [RSD_AXI_LEN_W-1:0] link_beats_m1;
  wire link_last;

  rsd_axi_rsplit #(
      .NUM_BANKS(NUM_BANKS),
      .AXI_ID_W (AXI_ID_W),
      .ROW_W    (ROW_W)
  ) u_rsplit (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ar_valid),
      .cmd_ready(ar_ready),
      .cmd_id(ar_cmd[CMD_W-1-:AXI_ID_W]),
      .cmd_addr(ar_cmd[CMD_W-AXI_ID_W-1-:RSD_AXI_ADDR_W]),
      .cmd_len(ar_cmd[RSD_AXI_SIZE_W+RSD_AXI_BURST_W+:RSD_AXI_LEN_W]),
      .cmd_size(ar_cmd[RSD_AXI_BURST_W+:RSD_AXI_SIZE_W]),
      .cmd_burst(ar_cmd[0+:RSD_AXI_BURST_W]),
      .cfg_mask_pc(cfg_mask_pc),
      .cfg_mask_bg0(cfg_mask_bg0),
      .cfg_mask_bg1(cfg_mask_bg1),
      .cfg_mask_ba0(cfg_mask_ba0),
      .cfg_mask_ba1(cfg_mask_ba1),
      .axi_rd_valid(axi_rd_valid),
      .axi_rd_bank(axi_rd_bank),
      .axi_rd_row(axi_rd_row),
      .axi_rd_chunk(axi_rd_chunk),
      .axi_rd_mask(axi_rd_mask),
      .rq_rd_ready(rq_rd_ready),
      .err_slot_free(err_slot_free),
      .report_busy(rd_report_busy),
      .link_valid(link_valid),
      .link_pc(link_pc),
      .link_err(link_err),
      .link_id(link_id),
      .link_beats_m1(link_beats_m1),
      .link_last(link_last),
      .report_valid(rd_report_valid),
      .report_addr(rd_report_addr)
  );

  // REORDER LISTS
  wire pick_enable;
  wire pick_valid;
  wire [INDEX_W-1:0] pick_index;
  wire [AXI_ID_W-1:0] pick_id;
  wire [RSD_AXI_LEN_W-1:0] pick_beats_m1;
  wire pick_last;
  wire pick_err;

  rsd_axi_rob #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W(AXI_ID_W)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_pc(link_pc),
      .link_err(link_err),
      .link_id(link_id),
      .link_beats_m1(link_beats_m1),
      .link_last(link_last),
      .rq_rd_entry(rq_rd_entry),
      .err_slot_free(err_slot_free),
      .rq_rd_done(rq_rd_done),
      .pick_enable(pick_enable),
      .pick_valid(pick_valid),
      .pick_index(pick_index),
      .pick_id(pick_id),
      .pick_beats_m1(pick_beats_m1),
      .pick_last(pick_last),
      .pick_err(pick_err)
  );

  // READ DRAIN
  rsd_axi_rdrain #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W(AXI_ID_W)
  ) u_rdrain (
      .clk(clk),
      .rst_n(rst_n),
      .pick_enable(pick_enable),
      .pick_valid(pick_valid),
      .pick_index(pick_index),
      .pick_id(pick_id),
      .pick_beats_m1(pick_beats_m1),
      .pick_last(pick_last),
      .pick_err(pick_err),
      .axi_drain_valid(axi_drain_valid),
      .axi_drain_entry(axi_drain_entry),
      .rq_drain_grant(rq_drain_grant),
      .rq_drain_data(rq_drain_data),
      .axi_free_valid(axi_free_valid),
      .axi_free_entry(axi_free_entry),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  // WRITE SPLIT
  wire wr_report_busy;
  wire wr_report_valid;
  wire [RSD_AXI_ADDR_W-1:0] wr_report_addr;
  wire resp_valid;
  wire [AXI_ID_W-1:0] resp_id;
  wire resp_err;

  rsd_axi_wsplit #(
      .NUM_BANKS(NUM_BANKS),
      .AXI_ID_W (AXI_ID_W),
      .ROW_W    (ROW_W)
  ) u_wsplit (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(aw_valid),
      .cmd_ready(aw_ready),
      .cmd_id(aw_cmd[CMD_W-1-:AXI_ID_W]),
      .cmd_addr(aw_cmd[CMD_W-AXI_ID_W-1-:RSD_AXI_ADDR_W]),
      .cmd_len(aw_cmd[RSD_AXI_SIZE_W+RSD_AXI_BURST_W+:RSD_AXI_LEN_W]),
      .cmd_size(aw_cmd[RSD_AXI_BURST_W+:RSD_AXI_SIZE_W]),
      .cmd_burst(aw_cmd[0+:RSD_AXI_BURST_W]),
      .cfg_mask_pc(cfg_mask_pc),
      .cfg_mask_bg0(cfg_mask_bg0),
      .cfg_mask_bg1(cfg_mask_bg1),
      .cfg_mask_ba0(cfg_mask_ba0),
      .cfg_mask_ba1(cfg_mask_ba1),
      .init_ready(init_ready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .axi_wr_valid(axi_wr_valid),
      .axi_wr_bank(axi_wr_bank),
      .axi_wr_row(axi_wr_row),
      .axi_wr_chunk(axi_wr_chunk),
      .axi_wr_mask(axi_wr_mask),
      .axi_wr_strb(axi_wr_strb),
      .axi_wr_data(axi_wr_data),
      .rq_wr_ready(rq_wr_ready),
      .report_busy(wr_report_busy),
      .report_valid(wr_report_valid),
      .report_addr(wr_report_addr),
      .resp_valid(resp_valid),
      .resp_id(resp_id),
      .resp_err(resp_err)
  );

  // WRITE RESPONSE
  rsd_axi_bresp #(
      .AXI_ID_W(AXI_ID_W),
      .DEPTH(RSD_MAX_WRITES)
  ) u_bresp (
      .clk(clk),
      .rst_n(rst_n),
      .resp_valid(resp_valid),
      .resp_id(resp_id),
      .resp_err(resp_err),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready)
  );

  // DECODE ERROR REPORT
  rsd_axi_decerr u_decerr (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_report_valid),
      .rd_addr(rd_report_addr),
      .rd_busy(rd_report_busy),
      .wr_valid(wr_report_valid),
      .wr_addr(wr_report_addr),
      .wr_busy(wr_report_busy),
      .axi_decerr(axi_decerr),
      .axi_decerr_addr(axi_decerr_addr)
  );

endmodule
