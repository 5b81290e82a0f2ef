// Per-PC bank state and timing windows in 1.25 ns slot units.
module rsd_bank #(
    parameter integer NUM_BANKS = 48,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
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
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    bk_open,
    bk_row,
    bk_act_ok,
    bk_pre_ok,
    bk_refpb_ok,
    bk_rd_ok,
    bk_wr_ok,
    bk_prea_ok,
    bk_refab_ok,
    bk_mrs_ok,
    bk_sre_ok,
    bk_srx_ok,
    bk_in_sr
);

  `include "rsd_defs.vh"

  input wire clk;
  input wire rst_n;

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

  // COMMANDS ON THE PHY PORT THIS CLOCK
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;
  input wire [ROW_W-1:0] sc_row_row;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;

  // BANK STATE AFTER THIS CLOCK
  output wire [NUM_BANKS-1:0] bk_open;
  output wire [NUM_BANKS*ROW_W-1:0] bk_row;

  // LEGALITY FOR THE NEXT CLOCK
  output wire [NUM_BANKS-1:0] bk_act_ok;
  output wire [NUM_BANKS-1:0] bk_pre_ok;
  output wire [NUM_BANKS-1:0] bk_refpb_ok;
  output wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;  // [slot*NUM_BANKS+bank]
  output wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  output wire bk_prea_ok;
  output wire bk_refab_ok;
  output wire bk_mrs_ok;
  output wire bk_sre_ok;
  output wire bk_srx_ok;
  output wire bk_in_sr;

endmodule
