// One pseudo-channel: queues, data buffers, scheduler, bank timers and read-merge-write.
module rsd_pc #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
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
    cfg_t_rcd,
    cfg_t_rp,
    cfg_t_ras,
    cfg_t_rc,
    cfg_t_rrds,
    cfg_t_rrdl,
    cfg_t_faw,
    cfg_t_ccdl,
    cfg_t_rtp,
    cfg_t_rd2wr,
    cfg_t_wr2rds,
    cfg_t_wr2rdl,
    cfg_t_wr2pre,
    cfg_t_rfcpb,
    cfg_t_rfcab,
    cfg_t_rrefd,
    cfg_t_xs,
    cfg_t_ckesr,
    cfg_t_mrd,
    cfg_row_policy,
    cfg_wr_high,
    cfg_wr_low,
    cfg_idle_close,
    cfg_urgent_age,
    cfg_age_cap,
    cfg_rmw_reserve,
    temperature,
    cfg_t_refi,
    cfg_temp_2x,
    cfg_temp_4x,
    cfg_temp_hyst,
    cfg_sr_idle,
    cfg_sr_req,
    axi_outstanding,
    init_ref_enable,
    init_ref_forced,
    init_stop,
    age_update_hold,
    init_req_valid,
    init_req_cmd,
    init_req_mr,
    init_req_value,
    pc_init_ack,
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
    pc_quiet,
    pc_age_err,
    pc_forced_any,
    pc_in_sr,
    pc_rate,
    pc_debt_err,
    pc_stat_row_hit,
    pc_stat_forward,
    pc_stat_merge,
    pc_stat_rmw,
    pc_stat_turnaround
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // READ AND WRITE CHUNKS FROM RSD_AXI
  input wire axi_rd_valid;
  input wire [RSD_BANK_W-1:0] axi_rd_bank;
  input wire [ROW_W-1:0] axi_rd_row;
  input wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  input wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  output wire rq_rd_ready;
  output wire [ENTRY_W-1:0] rq_rd_entry;
  input wire axi_wr_valid;
  input wire [RSD_BANK_W-1:0] axi_wr_bank;
  input wire [ROW_W-1:0] axi_wr_row;
  input wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  input wire [RSD_CHUNK_COLS-1:0] axi_wr_mask;
  input wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  input wire [RSD_AXI_DATA_W-1:0] axi_wr_data;
  output wire rq_wr_ready;

  // READ COMPLETION, DRAIN AND FREE
  output wire [QUEUE_DEPTH-1:0] rq_rd_done;
  input wire axi_drain_valid;
  input wire [ENTRY_W-1:0] axi_drain_entry;
  output wire rq_drain_grant;
  output wire [RSD_AXI_DATA_W-1:0] rq_drain_data;
  input wire axi_free_valid;
  input wire [ENTRY_W-1:0] axi_free_entry;

  // TIMINGS IN SLOTS
  input wire [RSD_TIMER_W-1:0] cfg_t_rcd;
  input wire [RSD_TIMER_W-1:0] cfg_t_rp;
  input wire [RSD_TIMER_W-1:0] cfg_t_ras;
  input wire [RSD_TIMER_W-1:0] cfg_t_rc;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrds;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_faw;
  input wire [RSD_TIMER_W-1:0] cfg_t_ccdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_rtp;
  input wire [RSD_TIMER_W-1:0] cfg_t_rd2wr;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2rds;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2rdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2pre;
  input wire [RSD_TIMER_W-1:0] cfg_t_rfcpb;
  input wire [RSD_TIMER_W-1:0] cfg_t_rfcab;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrefd;
  input wire [RSD_TIMER_W-1:0] cfg_t_xs;
  input wire [RSD_TIMER_W-1:0] cfg_t_ckesr;
  input wire [RSD_TIMER_W-1:0] cfg_t_mrd;

  // POLICY
  input wire [RSD_POLICY_W-1:0] cfg_row_policy;
  input wire [ENTRY_W:0] cfg_wr_high;
  input wire [ENTRY_W:0] cfg_wr_low;
  input wire [RSD_TIMER_W-1:0] cfg_idle_close;
  input wire [RSD_AGE_W-1:0] cfg_urgent_age;
  input wire [RSD_AGE_W-1:0] cfg_age_cap;
  input wire [ENTRY_W:0] cfg_rmw_reserve;

  // REFRESH SETTINGS
  input wire [7:0] temperature;
  input wire [RSD_REFI_W-1:0] cfg_t_refi;
  input wire [7:0] cfg_temp_2x;
  input wire [7:0] cfg_temp_4x;
  input wire [3:0] cfg_temp_hyst;
  input wire [15:0] cfg_sr_idle;
  input wire cfg_sr_req;
  input wire axi_outstanding;

  // INITIALIZATION AND CHANNEL STOP
  input wire init_ref_enable;
  input wire init_ref_forced;
  input wire init_stop;
  input wire age_update_hold;  // an update handshake is set at the port
  input wire init_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] init_req_cmd;
  input wire [RSD_MR_NUM_W-1:0] init_req_mr;
  input wire [RSD_MR_VALUE_W-1:0] init_req_value;
  output wire pc_init_ack;

  // PHY ROW SLOT
  output wire phy_row_valid;
  output wire [RSD_ROW_CMD_W-1:0] phy_row_cmd;
  output wire [RSD_SID_W-1:0] phy_row_sid;
  output wire [RSD_BG_W-1:0] phy_row_bg;
  output wire [RSD_BA_W-1:0] phy_row_ba;
  output wire [ROW_W-1:0] phy_row_row;
  output wire [RSD_MR_NUM_W-1:0] phy_row_mr;
  output wire [RSD_MR_VALUE_W-1:0] phy_row_value;

  // PHY COLUMN SLOTS AND DATA
  output wire [RSD_NUM_SLOTS-1:0] phy_col_valid;
  output wire [RSD_NUM_SLOTS-1:0] phy_col_write;
  output wire [RSD_NUM_SLOTS-1:0] phy_col_ap;
  output wire [RSD_NUM_SLOTS*RSD_SID_W-1:0] phy_col_sid;
  output wire [RSD_NUM_SLOTS*RSD_BG_W-1:0] phy_col_bg;
  output wire [RSD_NUM_SLOTS*RSD_BA_W-1:0] phy_col_ba;
  output wire [RSD_NUM_SLOTS*RSD_COL_W-1:0] phy_col_col;
  output wire [RSD_NUM_SLOTS-1:0] phy_wdata_valid;
  output wire [RSD_NUM_SLOTS*RSD_COL_DATA_W-1:0] phy_wdata;
  input wire [RSD_NUM_SLOTS-1:0] phy_rdata_valid;
  input wire [RSD_NUM_SLOTS*RSD_COL_DATA_W-1:0] phy_rdata;

  // STATUS
  output wire pc_quiet;
  output wire pc_age_err;
  output wire pc_forced_any;
  output wire pc_in_sr;
  output wire [1:0] pc_rate;
  output wire pc_debt_err;
  output wire [RSD_NUM_SLOTS-1:0] pc_stat_row_hit;
  output wire [2*RSD_CHUNK_COLS-1:0] pc_stat_forward;
  output wire pc_stat_merge;
  output wire pc_stat_rmw;
  output wire pc_stat_turnaround;

  // QUEUE STATE
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;
  wire [2*RSD_CHUNK_COLS-1:0] rq_stat_forward;
  wire rq_stat_merge;

  // DATA BUFFERS
  wire rq_axi_wr_en;
  wire rq_axi_wr_new;
  wire [ENTRY_W-1:0] rq_axi_wr_entry;
  wire [RSD_CHUNK_COLS-1:0] rq_rmw_copy_mask;
  wire [RSD_NUM_SLOTS-1:0] rq_ret_valid;
  wire [RSD_NUM_SLOTS*ENTRY_W-1:0] rq_ret_entry;
  wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] rq_ret_pos;
  wire [RSD_CHUNK_COLS-1:0] rq_copy_rbuf_wr_en;
  wire [RSD_CHUNK_COLS*ENTRY_W-1:0] rq_copy_rbuf_wr_addr;
  wire [RSD_CHUNK_COLS*RSD_COL_DATA_W-1:0] rq_copy_rbuf_wr_data;
  wire [RSD_CHUNK_COLS-1:0] rq_copy_wbuf_rd_en;
  wire [RSD_CHUNK_COLS*ENTRY_W-1:0] rq_copy_wbuf_rd_addr;
  wire rq_buf_fill_valid;
  wire [ENTRY_W-1:0] rq_buf_fill_wentry;
  wire [ENTRY_W-1:0] rq_buf_fill_rentry;
  wire [RSD_CHUNK_COLS-1:0] rq_buf_fill_mask;
  wire [RSD_CHUNK_COLS-1:0] rq_buf_rbuf_busy;
  wire [RSD_CHUNK_COLS-1:0] rq_buf_wbuf_busy;
  wire [RSD_CHUNK_COLS*RSD_COL_DATA_W-1:0] rq_buf_wbuf_data;
  wire rq_buf_wdata_owed;

  // READ-MERGE-WRITE
  wire rmw_alloc_valid;
  wire [ENTRY_W-1:0] rmw_alloc_wentry;
  wire rq_rmw_ready;
  wire [ENTRY_W-1:0] rq_rmw_rentry;
  wire [QUEUE_DEPTH-1:0] rq_rmw_done;
  wire rmw_copy_valid;
  wire [ENTRY_W-1:0] rmw_copy_rentry;
  wire [ENTRY_W-1:0] rmw_copy_wentry;
  wire [QUEUE_DEPTH-1:0] rq_wr_part;
  // Observed by the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rmw_busy;
  wire sc_write_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rmw_stat_start;

  // BANK STATE
  wire [NUM_BANKS-1:0] bk_open;
  wire [NUM_BANKS*ROW_W-1:0] bk_row;
  wire [NUM_BANKS-1:0] bk_act_ok;
  wire [NUM_BANKS-1:0] bk_idle;
  wire [NUM_BANKS-1:0] bk_pre_ok;
  wire [NUM_BANKS-1:0] bk_refpb_ok;
  wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  wire bk_prea_ok;
  wire bk_refab_ok;
  wire bk_mrs_ok;
  wire bk_sre_ok;
  wire bk_srx_ok;
  wire bk_in_sr;

  // PORT COMMANDS
  wire sc_row_valid;
  wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  wire [RSD_BANK_W-1:0] sc_row_bank;
  wire [ROW_W-1:0] sc_row_row;
  wire [RSD_MR_NUM_W-1:0] sc_row_mr;
  wire [RSD_MR_VALUE_W-1:0] sc_row_value;
  wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  wire [RSD_NUM_SLOTS*RSD_COL_W-1:0] sc_col_col;
  wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;
  wire sc_stat_turnaround;
  wire [RSD_NUM_SLOTS-1:0] sc_stat_row_hit;
  wire sc_ref_ack;

  // REFRESH
  wire ref_req_valid;
  wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;
  wire [RSD_BANK_W-1:0] ref_req_bank;
  wire ref_req_forced;
  wire [NUM_BANKS-1:0] ref_hold;
  wire ref_sr_busy;

  rsd_ref #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_ref_enable(init_ref_enable),
      .init_ref_forced(init_ref_forced),
      .temperature    (temperature),
      .cfg_t_refi     (cfg_t_refi),
      .cfg_temp_2x    (cfg_temp_2x),
      .cfg_temp_4x    (cfg_temp_4x),
      .cfg_temp_hyst  (cfg_temp_hyst),
      .cfg_sr_idle    (cfg_sr_idle),
      .cfg_sr_req     (cfg_sr_req),
      .cfg_t_xs       (cfg_t_xs),
      .rq_rd_pend     (rq_rd_pend),
      .rq_rd_bank     (rq_rd_bank),
      .rq_wr_pend     (rq_wr_pend),
      .rq_wr_bank     (rq_wr_bank),
      .axi_outstanding(axi_outstanding),
      .bk_open        (bk_open),
      .bk_refpb_ok    (bk_refpb_ok),
      .bk_in_sr       (bk_in_sr),
      .sc_ref_ack     (sc_ref_ack),
      .sc_ref_cmd     (sc_row_cmd),
      .sc_ref_bank    (sc_row_bank),
      .ref_req_valid  (ref_req_valid),
      .ref_req_cmd    (ref_req_cmd),
      .ref_req_bank   (ref_req_bank),
      .ref_req_forced (ref_req_forced),
      .ref_hold       (ref_hold),
      .ref_forced_any (pc_forced_any),
      .ref_rate       (pc_rate),
      .ref_in_sr      (pc_in_sr),
      .ref_sr_busy    (ref_sr_busy),
      .ref_debt_err   (pc_debt_err)
  );

  // HOLDS
  wire age_hold;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] sched_rd_pend;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] sched_rd_issue;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] sched_wr_pend;
  wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] sched_wr_issue;

  rsd_pc_hold #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_hold (
      .ref_hold       (ref_hold),
      .ref_sr_busy    (ref_sr_busy),
      .age_update_hold(age_update_hold),
      .rq_rd_bank     (rq_rd_bank),
      .rq_rd_pend     (rq_rd_pend),
      .rq_rd_issue    (rq_rd_issue),
      .rq_wr_bank     (rq_wr_bank),
      .rq_wr_pend     (rq_wr_pend),
      .rq_wr_issue    (rq_wr_issue),
      .age_hold       (age_hold),
      .sched_rd_pend  (sched_rd_pend),
      .sched_rd_issue (sched_rd_issue),
      .sched_wr_pend  (sched_wr_pend),
      .sched_wr_issue (sched_wr_issue)
  );

  rsd_rq #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W      (ROW_W)
  ) u_rq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .axi_rd_valid        (axi_rd_valid),
      .axi_rd_bank         (axi_rd_bank),
      .axi_rd_row          (axi_rd_row),
      .axi_rd_chunk        (axi_rd_chunk),
      .axi_rd_mask         (axi_rd_mask),
      .rq_rd_ready         (rq_rd_ready),
      .rq_rd_entry         (rq_rd_entry),
      .axi_wr_valid        (axi_wr_valid),
      .axi_wr_bank         (axi_wr_bank),
      .axi_wr_row          (axi_wr_row),
      .axi_wr_chunk        (axi_wr_chunk),
      .axi_wr_mask         (axi_wr_mask),
      .axi_wr_strb         (axi_wr_strb),
      .rq_wr_ready         (rq_wr_ready),
      .rq_rd_done          (rq_rd_done),
      .axi_free_valid      (axi_free_valid),
      .axi_free_entry      (axi_free_entry),
      .rmw_alloc_valid     (rmw_alloc_valid),
      .rmw_alloc_wentry    (rmw_alloc_wentry),
      .rq_rmw_ready        (rq_rmw_ready),
      .rq_rmw_rentry       (rq_rmw_rentry),
      .rq_rmw_done         (rq_rmw_done),
      .rmw_copy_rentry     (rmw_copy_rentry),
      .rq_wr_part          (rq_wr_part),
      .cfg_rmw_reserve     (cfg_rmw_reserve),
      .cfg_urgent_age      (cfg_urgent_age),
      .cfg_age_cap         (cfg_age_cap),
      .pc_age_hold         (age_hold),
      .bk_open             (bk_open),
      .bk_row              (bk_row),
      .rq_rd_pend          (rq_rd_pend),
      .rq_rd_issue         (rq_rd_issue),
      .rq_rd_bank          (rq_rd_bank),
      .rq_rd_row           (rq_rd_row),
      .rq_rd_chunk         (rq_rd_chunk),
      .rq_rd_hit           (rq_rd_hit),
      .rq_rd_older         (rq_rd_older),
      .rq_rd_urgent        (rq_rd_urgent),
      .rq_wr_pend          (rq_wr_pend),
      .rq_wr_issue         (rq_wr_issue),
      .rq_wr_bank          (rq_wr_bank),
      .rq_wr_row           (rq_wr_row),
      .rq_wr_chunk         (rq_wr_chunk),
      .rq_wr_hit           (rq_wr_hit),
      .rq_wr_older         (rq_wr_older),
      .rq_wr_urgent        (rq_wr_urgent),
      .rq_hold_pos         (rq_hold_pos),
      .sc_row_valid        (sc_row_valid),
      .sc_row_cmd          (sc_row_cmd),
      .sc_row_bank         (sc_row_bank),
      .sc_row_row          (sc_row_row),
      .sc_col_valid        (sc_col_valid),
      .sc_col_write        (sc_col_write),
      .sc_col_ap           (sc_col_ap),
      .sc_col_bank         (sc_col_bank),
      .sc_col_entry        (sc_col_entry),
      .sc_col_pos          (sc_col_pos),
      .phy_rdata_valid     (phy_rdata_valid),
      .rq_axi_wr_en        (rq_axi_wr_en),
      .rq_axi_wr_new       (rq_axi_wr_new),
      .rq_axi_wr_entry     (rq_axi_wr_entry),
      .rq_rmw_copy_mask    (rq_rmw_copy_mask),
      .rq_ret_valid        (rq_ret_valid),
      .rq_ret_entry        (rq_ret_entry),
      .rq_ret_pos          (rq_ret_pos),
      .rq_copy_rbuf_wr_en  (rq_copy_rbuf_wr_en),
      .rq_copy_rbuf_wr_addr(rq_copy_rbuf_wr_addr),
      .rq_copy_rbuf_wr_data(rq_copy_rbuf_wr_data),
      .rq_copy_wbuf_rd_en  (rq_copy_wbuf_rd_en),
      .rq_copy_wbuf_rd_addr(rq_copy_wbuf_rd_addr),
      .rq_buf_fill_valid   (rq_buf_fill_valid),
      .rq_buf_fill_wentry  (rq_buf_fill_wentry),
      .rq_buf_fill_rentry  (rq_buf_fill_rentry),
      .rq_buf_fill_mask    (rq_buf_fill_mask),
      .rq_buf_rbuf_busy    (rq_buf_rbuf_busy),
      .rq_buf_wbuf_busy    (rq_buf_wbuf_busy),
      .rq_buf_wbuf_data    (rq_buf_wbuf_data),
      .rq_buf_wdata_owed   (rq_buf_wdata_owed),
      .rq_quiet            (pc_quiet),
      .rq_age_err          (pc_age_err),
      .rq_stat_forward     (rq_stat_forward),
      .rq_stat_merge       (rq_stat_merge)
  );

  rsd_rq_buf #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_wr_en        (rq_axi_wr_en),
      .axi_wr_new       (rq_axi_wr_new),
      .axi_wr_entry     (rq_axi_wr_entry),
      .axi_wr_strb      (axi_wr_strb),
      .axi_wr_data      (axi_wr_data),
      .rmw_copy_valid   (rmw_copy_valid),
      .rmw_copy_rentry  (rmw_copy_rentry),
      .rmw_copy_wentry  (rmw_copy_wentry),
      .rmw_copy_mask    (rq_rmw_copy_mask),
      .fill_valid       (rq_buf_fill_valid),
      .fill_wentry      (rq_buf_fill_wentry),
      .fill_rentry      (rq_buf_fill_rentry),
      .fill_mask        (rq_buf_fill_mask),
      .axi_drain_valid  (axi_drain_valid),
      .axi_drain_entry  (axi_drain_entry),
      .rq_drain_grant   (rq_drain_grant),
      .rq_drain_data    (rq_drain_data),
      .ret_valid        (rq_ret_valid),
      .ret_entry        (rq_ret_entry),
      .ret_pos          (rq_ret_pos),
      .phy_rdata        (phy_rdata),
      .rbuf_busy        (rq_buf_rbuf_busy),
      .copy_rbuf_wr_en  (rq_copy_rbuf_wr_en),
      .copy_rbuf_wr_addr(rq_copy_rbuf_wr_addr),
      .copy_rbuf_wr_data(rq_copy_rbuf_wr_data),
      .copy_wbuf_rd_en  (rq_copy_wbuf_rd_en),
      .copy_wbuf_rd_addr(rq_copy_wbuf_rd_addr),
      .wbuf_busy        (rq_buf_wbuf_busy),
      .wbuf_data        (rq_buf_wbuf_data),
      .sc_col_valid     (sc_col_valid),
      .sc_col_write     (sc_col_write),
      .sc_col_entry     (sc_col_entry),
      .sc_col_pos       (sc_col_pos),
      .rq_wdata_valid   (phy_wdata_valid),
      .rq_wdata         (phy_wdata),
      .wdata_owed       (rq_buf_wdata_owed)
  );

  rsd_rmw #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rmw (
      .clk             (clk),
      .rst_n           (rst_n),
      .rq_wr_part      (rq_wr_part),
      .rq_wr_older     (rq_wr_older),
      .rmw_alloc_valid (rmw_alloc_valid),
      .rmw_alloc_wentry(rmw_alloc_wentry),
      .rq_rmw_ready    (rq_rmw_ready),
      .rq_rmw_rentry   (rq_rmw_rentry),
      .rq_rmw_done     (rq_rmw_done),
      .rmw_copy_valid  (rmw_copy_valid),
      .rmw_copy_rentry (rmw_copy_rentry),
      .rmw_copy_wentry (rmw_copy_wentry),
      .rmw_busy        (rmw_busy),
      .rmw_stat_start  (rmw_stat_start)
  );

  rsd_bank #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_t_rcd   (cfg_t_rcd),
      .cfg_t_rp    (cfg_t_rp),
      .cfg_t_ras   (cfg_t_ras),
      .cfg_t_rc    (cfg_t_rc),
      .cfg_t_rrds  (cfg_t_rrds),
      .cfg_t_rrdl  (cfg_t_rrdl),
      .cfg_t_faw   (cfg_t_faw),
      .cfg_t_ccdl  (cfg_t_ccdl),
      .cfg_t_rtp   (cfg_t_rtp),
      .cfg_t_rd2wr (cfg_t_rd2wr),
      .cfg_t_wr2rds(cfg_t_wr2rds),
      .cfg_t_wr2rdl(cfg_t_wr2rdl),
      .cfg_t_wr2pre(cfg_t_wr2pre),
      .cfg_t_rfcpb (cfg_t_rfcpb),
      .cfg_t_rfcab (cfg_t_rfcab),
      .cfg_t_rrefd (cfg_t_rrefd),
      .cfg_t_xs    (cfg_t_xs),
      .cfg_t_ckesr (cfg_t_ckesr),
      .cfg_t_mrd   (cfg_t_mrd),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd  (sc_row_cmd),
      .sc_row_bank (sc_row_bank),
      .sc_row_row  (sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap   (sc_col_ap),
      .sc_col_bank (sc_col_bank),
      .bk_open     (bk_open),
      .bk_row      (bk_row),
      .bk_act_ok   (bk_act_ok),
      .bk_idle     (bk_idle),
      .bk_pre_ok   (bk_pre_ok),
      .bk_refpb_ok (bk_refpb_ok),
      .bk_rd_ok    (bk_rd_ok),
      .bk_wr_ok    (bk_wr_ok),
      .bk_prea_ok  (bk_prea_ok),
      .bk_refab_ok (bk_refab_ok),
      .bk_mrs_ok   (bk_mrs_ok),
      .bk_sre_ok   (bk_sre_ok),
      .bk_srx_ok   (bk_srx_ok),
      .bk_in_sr    (bk_in_sr)
  );

  rsd_sched #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W      (ROW_W)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_row_policy    (cfg_row_policy),
      .cfg_wr_high       (cfg_wr_high),
      .cfg_wr_low        (cfg_wr_low),
      .cfg_idle_close    (cfg_idle_close),
      .cfg_t_rcd         (cfg_t_rcd),
      .cfg_t_ccdl        (cfg_t_ccdl),
      .rq_rd_pend        (sched_rd_pend),
      .rq_rd_issue       (sched_rd_issue),
      .rq_rd_bank        (rq_rd_bank),
      .rq_rd_row         (rq_rd_row),
      .rq_rd_chunk       (rq_rd_chunk),
      .rq_rd_hit         (rq_rd_hit),
      .rq_rd_older       (rq_rd_older),
      .rq_rd_urgent      (rq_rd_urgent),
      .rq_wr_pend        (sched_wr_pend),
      .rq_wr_issue       (sched_wr_issue),
      .rq_wr_bank        (rq_wr_bank),
      .rq_wr_row         (rq_wr_row),
      .rq_wr_chunk       (rq_wr_chunk),
      .rq_wr_hit         (rq_wr_hit),
      .rq_wr_older       (rq_wr_older),
      .rq_wr_urgent      (rq_wr_urgent),
      .rq_hold_pos       (rq_hold_pos),
      .bk_open           (bk_open),
      .bk_act_ok         (bk_act_ok),
      .bk_idle           (bk_idle),
      .bk_pre_ok         (bk_pre_ok),
      .bk_refpb_ok       (bk_refpb_ok),
      .bk_rd_ok          (bk_rd_ok),
      .bk_wr_ok          (bk_wr_ok),
      .bk_prea_ok        (bk_prea_ok),
      .bk_refab_ok       (bk_refab_ok),
      .bk_mrs_ok         (bk_mrs_ok),
      .bk_sre_ok         (bk_sre_ok),
      .bk_srx_ok         (bk_srx_ok),
      .ref_req_valid     (ref_req_valid),
      .ref_req_cmd       (ref_req_cmd),
      .ref_req_bank      (ref_req_bank),
      .ref_req_forced    (ref_req_forced),
      .sc_ref_ack        (sc_ref_ack),
      .init_stop         (init_stop),
      .init_req_valid    (init_req_valid),
      .init_req_cmd      (init_req_cmd),
      .init_req_mr       (init_req_mr),
      .init_req_value    (init_req_value),
      .sc_init_ack       (pc_init_ack),
      .sc_row_valid      (sc_row_valid),
      .sc_row_cmd        (sc_row_cmd),
      .sc_row_bank       (sc_row_bank),
      .sc_row_row        (sc_row_row),
      .sc_row_mr         (sc_row_mr),
      .sc_row_value      (sc_row_value),
      .sc_col_valid      (sc_col_valid),
      .sc_col_write      (sc_col_write),
      .sc_col_ap         (sc_col_ap),
      .sc_col_bank       (sc_col_bank),
      .sc_col_col        (sc_col_col),
      .sc_col_entry      (sc_col_entry),
      .sc_col_pos        (sc_col_pos),
      .sc_write_mode     (sc_write_mode),
      .sc_stat_turnaround(sc_stat_turnaround),
      .sc_stat_row_hit   (sc_stat_row_hit)
  );

  // ACTIVITY
  assign pc_stat_row_hit = sc_stat_row_hit;
  assign pc_stat_forward = rq_stat_forward;
  assign pc_stat_merge = rq_stat_merge;
  assign pc_stat_rmw = rmw_stat_start;
  assign pc_stat_turnaround = sc_stat_turnaround;

  // PHY FIELDS
  assign phy_row_valid = sc_row_valid;
  assign phy_row_cmd = sc_row_cmd;
  assign phy_row_sid = sc_row_bank[RSD_BANK_W-1-:RSD_SID_W];
  assign phy_row_bg = sc_row_bank[RSD_BA_W+:RSD_BG_W];
  assign phy_row_ba = sc_row_bank[0+:RSD_BA_W];
  assign phy_row_row = sc_row_row;
  assign phy_row_mr = sc_row_mr;
  assign phy_row_value = sc_row_value;
  assign phy_col_valid = sc_col_valid;
  assign phy_col_write = sc_col_write;
  assign phy_col_ap = sc_col_ap;
  assign phy_col_col = sc_col_col;

  genvar slot;
  generate
    for (slot = 0; slot < RSD_NUM_SLOTS; slot = slot + 1) begin : g_col_fields
      assign phy_col_sid[slot*RSD_SID_W+:RSD_SID_W] =
          sc_col_bank[slot*RSD_BANK_W+RSD_BA_W+RSD_BG_W+:RSD_SID_W];
      assign phy_col_bg[slot*RSD_BG_W+:RSD_BG_W] = sc_col_bank[slot*RSD_BANK_W+RSD_BA_W+:RSD_BG_W];
      assign phy_col_ba[slot*RSD_BA_W+:RSD_BA_W] = sc_col_bank[slot*RSD_BANK_W+:RSD_BA_W];
    end
  endgenerate

endmodule
