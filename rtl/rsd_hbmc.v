// Resende-HBMC top level: one HBM3 channel as two pseudo-channels behind AXI4.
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

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  // RESET
  wire rst_n_sync;

  rsd_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // REGISTERS
  wire cfg_init_start;
  wire cfg_sr_req;
  wire [RSD_POLICY_W-1:0] cfg_row_policy;
  wire [RSD_TIMER_W-1:0] cfg_t_rcd;
  wire [RSD_TIMER_W-1:0] cfg_t_rp;
  wire [RSD_TIMER_W-1:0] cfg_t_ras;
  wire [RSD_TIMER_W-1:0] cfg_t_rc;
  wire [RSD_TIMER_W-1:0] cfg_t_rrds;
  wire [RSD_TIMER_W-1:0] cfg_t_rrdl;
  wire [RSD_TIMER_W-1:0] cfg_t_faw;
  wire [RSD_TIMER_W-1:0] cfg_t_ccdl;
  wire [RSD_TIMER_W-1:0] cfg_t_rtp;
  wire [RSD_TIMER_W-1:0] cfg_t_rd2wr;
  wire [RSD_TIMER_W-1:0] cfg_t_wr2rds;
  wire [RSD_TIMER_W-1:0] cfg_t_wr2rdl;
  wire [RSD_TIMER_W-1:0] cfg_t_wr2pre;
  wire [RSD_TIMER_W-1:0] cfg_t_rfcpb;
  wire [RSD_TIMER_W-1:0] cfg_t_rfcab;
  wire [RSD_TIMER_W-1:0] cfg_t_rrefd;
  wire [RSD_TIMER_W-1:0] cfg_t_xs;
  wire [RSD_TIMER_W-1:0] cfg_t_ckesr;
  wire [RSD_TIMER_W-1:0] cfg_t_mrd;
  wire [RSD_REFI_W-1:0] cfg_t_refi;
  wire [ROW_W-1:0] cfg_mask_pc;
  wire [ROW_W-1:0] cfg_mask_bg0;
  wire [ROW_W-1:0] cfg_mask_bg1;
  wire [ROW_W-1:0] cfg_mask_ba0;
  wire [ROW_W-1:0] cfg_mask_ba1;
  wire [7:0] cfg_temp_2x;
  wire [7:0] cfg_temp_4x;
  wire [3:0] cfg_temp_hyst;
  wire [15:0] cfg_sr_idle;
  wire [ENTRY_W:0] cfg_wr_high;
  wire [ENTRY_W:0] cfg_wr_low;
  wire [RSD_AGE_W-1:0] cfg_age_cap;
  wire [RSD_AGE_W-1:0] cfg_urgent_age;
  wire [ENTRY_W:0] cfg_rmw_reserve;
  wire [23:0] cfg_update_interval;
  wire [RSD_TIMER_W-1:0] cfg_idle_close;
  wire [5:0] cfg_table_len;
  wire csr_table_we;
  wire [4:0] csr_table_addr;
  wire [RSD_APB_DATA_W-1:0] csr_table_wdata;

  // INITIALIZATION
  wire [RSD_APB_DATA_W-1:0] init_table_rdata;
  wire [RSD_NUM_PC-1:0] init_req_valid;
  wire [RSD_ROW_CMD_W-1:0] init_req_cmd;
  wire [RSD_MR_NUM_W-1:0] init_req_mr;
  wire [RSD_MR_VALUE_W-1:0] init_req_value;
  wire init_stop;
  wire init_ready;
  wire init_busy;
  wire init_in_update;
  wire init_update_err;
  wire init_ref_enable;
  wire init_ref_forced;

  // AGE HOLD
  // Queued requests do not age in a clock with an update handshake set at the port.
  wire age_update_hold = phy_update_req | phy_update_ack | ctrl_update_req;

  // AXI TO PC
  wire [RSD_NUM_PC-1:0] axi_rd_valid;
  wire [RSD_BANK_W-1:0] axi_rd_bank;
  wire [ROW_W-1:0] axi_rd_row;
  wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  wire [RSD_NUM_PC-1:0] rq_rd_ready;
  wire [RSD_NUM_PC*ENTRY_W-1:0] rq_rd_entry;
  wire [RSD_NUM_PC-1:0] axi_wr_valid;
  wire [RSD_BANK_W-1:0] axi_wr_bank;
  wire [ROW_W-1:0] axi_wr_row;
  wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  wire [RSD_CHUNK_COLS-1:0] axi_wr_mask;
  wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  wire [RSD_AXI_DATA_W-1:0] axi_wr_data;
  wire [RSD_NUM_PC-1:0] rq_wr_ready;
  wire [RSD_NUM_PC*QUEUE_DEPTH-1:0] rq_rd_done;
  wire [RSD_NUM_PC-1:0] axi_drain_valid;
  wire [RSD_NUM_PC*ENTRY_W-1:0] axi_drain_entry;
  wire [RSD_NUM_PC-1:0] rq_drain_grant;
  wire [RSD_NUM_PC*RSD_AXI_DATA_W-1:0] rq_drain_data;
  wire [RSD_NUM_PC-1:0] axi_free_valid;
  wire [RSD_NUM_PC*ENTRY_W-1:0] axi_free_entry;
  wire axi_decerr;
  wire [RSD_AXI_ADDR_W-1:0] axi_decerr_addr;
  wire axi_outstanding;
  wire [RSD_NUM_PC-1:0] pc_init_ack;
  wire [RSD_NUM_PC-1:0] pc_quiet;
  wire [RSD_NUM_PC-1:0] pc_age_err;
  wire [RSD_NUM_PC-1:0] pc_forced_any;
  wire [RSD_NUM_PC-1:0] pc_in_sr;
  wire [RSD_NUM_PC*2-1:0] pc_rate;
  wire [RSD_NUM_PC-1:0] pc_debt_err;
  wire [RSD_NUM_PC*RSD_NUM_SLOTS-1:0] pc_stat_row_hit;
  wire [RSD_NUM_PC*2*RSD_CHUNK_COLS-1:0] pc_stat_forward;
  wire [RSD_NUM_PC-1:0] pc_stat_merge;
  wire [RSD_NUM_PC-1:0] pc_stat_rmw;
  wire [RSD_NUM_PC-1:0] pc_stat_turnaround;

  rsd_csr #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W   (AXI_ID_W),
      .ROW_W      (ROW_W)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .init_ready         (init_ready),
      .init_busy          (init_busy),
      .init_in_update     (init_in_update),
      .init_update_err    (init_update_err),
      .init_table_rdata   (init_table_rdata),
      .pc_in_sr           (pc_in_sr),
      .pc_rate            (pc_rate),
      .pc_debt_err        (pc_debt_err),
      .pc_age_err         (pc_age_err),
      .axi_decerr         (axi_decerr),
      .axi_decerr_addr    (axi_decerr_addr),
      .phy_row_valid      (phy_row_valid),
      .phy_row_cmd        (phy_row_cmd),
      .phy_col_valid      (phy_col_valid),
      .phy_col_write      (phy_col_write),
      .pc_stat_row_hit    (pc_stat_row_hit),
      .pc_stat_forward    (pc_stat_forward),
      .pc_stat_merge      (pc_stat_merge),
      .pc_stat_rmw        (pc_stat_rmw),
      .pc_stat_turnaround (pc_stat_turnaround),
      .cfg_init_start     (cfg_init_start),
      .cfg_sr_req         (cfg_sr_req),
      .cfg_row_policy     (cfg_row_policy),
      .cfg_t_rcd          (cfg_t_rcd),
      .cfg_t_rp           (cfg_t_rp),
      .cfg_t_ras          (cfg_t_ras),
      .cfg_t_rc           (cfg_t_rc),
      .cfg_t_rrds         (cfg_t_rrds),
      .cfg_t_rrdl         (cfg_t_rrdl),
      .cfg_t_faw          (cfg_t_faw),
      .cfg_t_ccdl         (cfg_t_ccdl),
      .cfg_t_rtp          (cfg_t_rtp),
      .cfg_t_rd2wr        (cfg_t_rd2wr),
      .cfg_t_wr2rds       (cfg_t_wr2rds),
      .cfg_t_wr2rdl       (cfg_t_wr2rdl),
      .cfg_t_wr2pre       (cfg_t_wr2pre),
      .cfg_t_rfcpb        (cfg_t_rfcpb),
      .cfg_t_rfcab        (cfg_t_rfcab),
      .cfg_t_rrefd        (cfg_t_rrefd),
      .cfg_t_xs           (cfg_t_xs),
      .cfg_t_ckesr        (cfg_t_ckesr),
      .cfg_t_mrd          (cfg_t_mrd),
      .cfg_t_refi         (cfg_t_refi),
      .cfg_mask_pc        (cfg_mask_pc),
      .cfg_mask_bg0       (cfg_mask_bg0),
      .cfg_mask_bg1       (cfg_mask_bg1),
      .cfg_mask_ba0       (cfg_mask_ba0),
      .cfg_mask_ba1       (cfg_mask_ba1),
      .cfg_temp_2x        (cfg_temp_2x),
      .cfg_temp_4x        (cfg_temp_4x),
      .cfg_temp_hyst      (cfg_temp_hyst),
      .cfg_sr_idle        (cfg_sr_idle),
      .cfg_wr_high        (cfg_wr_high),
      .cfg_wr_low         (cfg_wr_low),
      .cfg_age_cap        (cfg_age_cap),
      .cfg_urgent_age     (cfg_urgent_age),
      .cfg_rmw_reserve    (cfg_rmw_reserve),
      .cfg_update_interval(cfg_update_interval),
      .cfg_idle_close     (cfg_idle_close),
      .cfg_table_len      (cfg_table_len),
      .csr_table_we       (csr_table_we),
      .csr_table_addr     (csr_table_addr),
      .csr_table_wdata    (csr_table_wdata)
  );

  rsd_init u_init (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cfg_init_start     (cfg_init_start),
      .cfg_table_len      (cfg_table_len),
      .cfg_update_interval(cfg_update_interval),
      .csr_table_we       (csr_table_we),
      .csr_table_addr     (csr_table_addr),
      .csr_table_wdata    (csr_table_wdata),
      .init_table_rdata   (init_table_rdata),
      .phy_init_complete  (phy_init_complete),
      .phy_update_req     (phy_update_req),
      .phy_update_ack     (phy_update_ack),
      .ctrl_update_req    (ctrl_update_req),
      .ctrl_update_ack    (ctrl_update_ack),
      .pc_quiet           (pc_quiet),
      .pc_init_ack        (pc_init_ack),
      .ref_forced_any     (pc_forced_any),
      .init_req_valid     (init_req_valid),
      .init_req_cmd       (init_req_cmd),
      .init_req_mr        (init_req_mr),
      .init_req_value     (init_req_value),
      .init_stop          (init_stop),
      .init_ready         (init_ready),
      .init_busy          (init_busy),
      .init_in_update     (init_in_update),
      .init_update_err    (init_update_err),
      .init_ref_enable    (init_ref_enable),
      .init_ref_forced    (init_ref_forced)
  );

  rsd_axi #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W   (AXI_ID_W),
      .ROW_W      (ROW_W)
  ) u_axi (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .init_ready     (init_ready),
      .cfg_mask_pc    (cfg_mask_pc),
      .cfg_mask_bg0   (cfg_mask_bg0),
      .cfg_mask_bg1   (cfg_mask_bg1),
      .cfg_mask_ba0   (cfg_mask_ba0),
      .cfg_mask_ba1   (cfg_mask_ba1),
      .axi_rd_valid   (axi_rd_valid),
      .axi_rd_bank    (axi_rd_bank),
      .axi_rd_row     (axi_rd_row),
      .axi_rd_chunk   (axi_rd_chunk),
      .axi_rd_mask    (axi_rd_mask),
      .rq_rd_ready    (rq_rd_ready),
      .rq_rd_entry    (rq_rd_entry),
      .axi_wr_valid   (axi_wr_valid),
      .axi_wr_bank    (axi_wr_bank),
      .axi_wr_row     (axi_wr_row),
      .axi_wr_chunk   (axi_wr_chunk),
      .axi_wr_mask    (axi_wr_mask),
      .axi_wr_strb    (axi_wr_strb),
      .axi_wr_data    (axi_wr_data),
      .rq_wr_ready    (rq_wr_ready),
      .rq_rd_done     (rq_rd_done),
      .axi_drain_valid(axi_drain_valid),
      .axi_drain_entry(axi_drain_entry),
      .rq_drain_grant (rq_drain_grant),
      .rq_drain_data  (rq_drain_data),
      .axi_free_valid (axi_free_valid),
      .axi_free_entry (axi_free_entry),
      .axi_decerr     (axi_decerr),
      .axi_decerr_addr(axi_decerr_addr),
      .axi_outstanding(axi_outstanding)
  );

  genvar pc;
  generate
    for (pc = 0; pc < RSD_NUM_PC; pc = pc + 1) begin : g_pc
      rsd_pc #(
          .NUM_BANKS  (NUM_BANKS),
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .ROW_W      (ROW_W)
      ) u_pc (
          .clk(clk),
          .rst_n(rst_n_sync),
          .axi_rd_valid(axi_rd_valid[pc]),
          .axi_rd_bank(axi_rd_bank),
          .axi_rd_row(axi_rd_row),
          .axi_rd_chunk(axi_rd_chunk),
          .axi_rd_mask(axi_rd_mask),
          .rq_rd_ready(rq_rd_ready[pc]),
          .rq_rd_entry(rq_rd_entry[pc*ENTRY_W+:ENTRY_W]),
          .axi_wr_valid(axi_wr_valid[pc]),
          .axi_wr_bank(axi_wr_bank),
          .axi_wr_row(axi_wr_row),
          .axi_wr_chunk(axi_wr_chunk),
          .axi_wr_mask(axi_wr_mask),
          .axi_wr_strb(axi_wr_strb),
          .axi_wr_data(axi_wr_data),
          .rq_wr_ready(rq_wr_ready[pc]),
          .rq_rd_done(rq_rd_done[pc*QUEUE_DEPTH+:QUEUE_DEPTH]),
          .axi_drain_valid(axi_drain_valid[pc]),
          .axi_drain_entry(axi_drain_entry[pc*ENTRY_W+:ENTRY_W]),
          .rq_drain_grant(rq_drain_grant[pc]),
          .rq_drain_data(rq_drain_data[pc*RSD_AXI_DATA_W+:RSD_AXI_DATA_W]),
          .axi_free_valid(axi_free_valid[pc]),
          .axi_free_entry(axi_free_entry[pc*ENTRY_W+:ENTRY_W]),
          .cfg_t_rcd(cfg_t_rcd),
          .cfg_t_rp(cfg_t_rp),
          .cfg_t_ras(cfg_t_ras),
          .cfg_t_rc(cfg_t_rc),
          .cfg_t_rrds(cfg_t_rrds),
          .cfg_t_rrdl(cfg_t_rrdl),
          .cfg_t_faw(cfg_t_faw),
          .cfg_t_ccdl(cfg_t_ccdl),
          .cfg_t_rtp(cfg_t_rtp),
          .cfg_t_rd2wr(cfg_t_rd2wr),
          .cfg_t_wr2rds(cfg_t_wr2rds),
          .cfg_t_wr2rdl(cfg_t_wr2rdl),
          .cfg_t_wr2pre(cfg_t_wr2pre),
          .cfg_t_rfcpb(cfg_t_rfcpb),
          .cfg_t_rfcab(cfg_t_rfcab),
          .cfg_t_rrefd(cfg_t_rrefd),
          .cfg_t_xs(cfg_t_xs),
          .cfg_t_ckesr(cfg_t_ckesr),
          .cfg_t_mrd(cfg_t_mrd),
          .cfg_row_policy(cfg_row_policy),
          .cfg_wr_high(cfg_wr_high),
          .cfg_wr_low(cfg_wr_low),
          .cfg_idle_close(cfg_idle_close),
          .cfg_urgent_age(cfg_urgent_age),
          .cfg_age_cap(cfg_age_cap),
          .cfg_rmw_reserve(cfg_rmw_reserve),
          .temperature(temperature),
          .cfg_t_refi(cfg_t_refi),
          .cfg_temp_2x(cfg_temp_2x),
          .cfg_temp_4x(cfg_temp_4x),
          .cfg_temp_hyst(cfg_temp_hyst),
          .cfg_sr_idle(cfg_sr_idle),
          .cfg_sr_req(cfg_sr_req),
          .axi_outstanding(axi_outstanding),
          .init_ref_enable(init_ref_enable),
          .init_ref_forced(init_ref_forced),
          .init_stop(init_stop),
          .age_update_hold(age_update_hold),
          .init_req_valid(init_req_valid[pc]),
          .init_req_cmd(init_req_cmd),
          .init_req_mr(init_req_mr),
          .init_req_value(init_req_value),
          .pc_init_ack(pc_init_ack[pc]),
          .phy_row_valid(phy_row_valid[pc]),
          .phy_row_cmd(phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W]),
          .phy_row_sid(phy_row_sid[pc*RSD_SID_W+:RSD_SID_W]),
          .phy_row_bg(phy_row_bg[pc*RSD_BG_W+:RSD_BG_W]),
          .phy_row_ba(phy_row_ba[pc*RSD_BA_W+:RSD_BA_W]),
          .phy_row_row(phy_row_row[pc*ROW_W+:ROW_W]),
          .phy_row_mr(phy_row_mr[pc*RSD_MR_NUM_W+:RSD_MR_NUM_W]),
          .phy_row_value(phy_row_value[pc*RSD_MR_VALUE_W+:RSD_MR_VALUE_W]),
          .phy_col_valid(phy_col_valid[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .phy_col_write(phy_col_write[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .phy_col_ap(phy_col_ap[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .phy_col_sid(phy_col_sid[pc*RSD_NUM_SLOTS*RSD_SID_W+:RSD_NUM_SLOTS*RSD_SID_W]),
          .phy_col_bg(phy_col_bg[pc*RSD_NUM_SLOTS*RSD_BG_W+:RSD_NUM_SLOTS*RSD_BG_W]),
          .phy_col_ba(phy_col_ba[pc*RSD_NUM_SLOTS*RSD_BA_W+:RSD_NUM_SLOTS*RSD_BA_W]),
          .phy_col_col(phy_col_col[pc*RSD_NUM_SLOTS*RSD_COL_W+:RSD_NUM_SLOTS*RSD_COL_W]),
          .phy_wdata_valid(phy_wdata_valid[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .phy_wdata(phy_wdata[pc*RSD_NUM_SLOTS*RSD_COL_DATA_W+:RSD_NUM_SLOTS*RSD_COL_DATA_W]),
          .phy_rdata_valid(phy_rdata_valid[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .phy_rdata(phy_rdata[pc*RSD_NUM_SLOTS*RSD_COL_DATA_W+:RSD_NUM_SLOTS*RSD_COL_DATA_W]),
          .pc_quiet(pc_quiet[pc]),
          .pc_age_err(pc_age_err[pc]),
          .pc_forced_any(pc_forced_any[pc]),
          .pc_in_sr(pc_in_sr[pc]),
          .pc_rate(pc_rate[pc*2+:2]),
          .pc_debt_err(pc_debt_err[pc]),
          .pc_stat_row_hit(pc_stat_row_hit[pc*RSD_NUM_SLOTS+:RSD_NUM_SLOTS]),
          .pc_stat_forward(pc_stat_forward[pc*2*RSD_CHUNK_COLS+:2*RSD_CHUNK_COLS]),
          .pc_stat_merge(pc_stat_merge[pc]),
          .pc_stat_rmw(pc_stat_rmw[pc]),
          .pc_stat_turnaround(pc_stat_turnaround[pc])
      );
    end
  endgenerate

endmodule
