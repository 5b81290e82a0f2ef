// Per-PC three-stage command scheduler and PHY command registers.
module rsd_sched #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    cfg_row_policy,
    cfg_wr_high,
    cfg_wr_low,
    cfg_idle_close,
    rq_rd_pend,
    rq_rd_issue,
    rq_rd_bank,
    rq_rd_row,
    rq_rd_chunk,
    rq_rd_hit,
    rq_rd_older,
    rq_rd_urgent,
    rq_rd_rmw,
    rq_wr_pend,
    rq_wr_issue,
    rq_wr_bank,
    rq_wr_row,
    rq_wr_chunk,
    rq_wr_hit,
    rq_wr_older,
    rq_wr_urgent,
    rq_hold_pos,
    bk_open,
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
    ref_req_valid,
    ref_req_cmd,
    ref_req_bank,
    ref_req_forced,
    sc_ref_ack,
    init_stop,
    init_req_valid,
    init_req_cmd,
    init_req_mr,
    init_req_value,
    sc_init_ack,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_row_mr,
    sc_row_value,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    sc_col_col,
    sc_col_entry,
    sc_col_pos,
    sc_write_mode,
    sc_stat_turnaround,
    sc_stat_row_hit
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // POLICY
  input wire [RSD_POLICY_W-1:0] cfg_row_policy;
  input wire [ENTRY_W:0] cfg_wr_high;  // write-drain watermarks in entries
  input wire [ENTRY_W:0] cfg_wr_low;
  input wire [RSD_TIMER_W-1:0] cfg_idle_close;  // clocks before an idle row closes, 0 disables

  // ENTRY STATE FROM RSD_RQ
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  input wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  input wire [QUEUE_DEPTH-1:0] rq_rd_rmw;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  input wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  input wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;

  // BANK STATE AND LEGALITY FROM RSD_BANK
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS-1:0] bk_act_ok;
  input wire [NUM_BANKS-1:0] bk_pre_ok;
  input wire [NUM_BANKS-1:0] bk_refpb_ok;
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  input wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  input wire bk_prea_ok;
  input wire bk_refab_ok;
  input wire bk_mrs_ok;
  input wire bk_sre_ok;
  input wire bk_srx_ok;

  // REFRESH REQUESTS
  input wire ref_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;  // PRE, REFPB, PREA, REFAB, SRE or SRX
  input wire [RSD_BANK_W-1:0] ref_req_bank;
  input wire ref_req_forced;
  output wire sc_ref_ack;  // the request is on the port this clock

  // INITIALIZATION AND CHANNEL STOP
  input wire init_stop;
  input wire init_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] init_req_cmd;  // MRS, PREA or REFAB
  input wire [RSD_MR_NUM_W-1:0] init_req_mr;
  input wire [RSD_MR_VALUE_W-1:0] init_req_value;
  output wire sc_init_ack;

  // PHY ROW SLOT
  output wire sc_row_valid;
  output wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  output wire [RSD_BANK_W-1:0] sc_row_bank;
  output wire [ROW_W-1:0] sc_row_row;
  output wire [RSD_MR_NUM_W-1:0] sc_row_mr;
  output wire [RSD_MR_VALUE_W-1:0] sc_row_value;

  // PHY COLUMN SLOTS AND THEIR QUEUE TAGS
  output wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  output wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  output wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  output wire [RSD_NUM_SLOTS*RSD_COL_W-1:0] sc_col_col;
  output wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  output wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;

  // STATUS
  output wire sc_write_mode;
  output wire sc_stat_turnaround;
  output wire sc_stat_row_hit;

endmodule
