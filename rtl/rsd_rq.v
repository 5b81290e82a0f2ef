// Per-PC request queues, data buffers, row-hit CAM and ordering hazards.
module rsd_rq #(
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
    rmw_alloc_valid,
    rmw_alloc_wentry,
    rq_rmw_ready,
    rq_rmw_rentry,
    rq_rmw_done,
    rmw_copy_valid,
    rmw_copy_rentry,
    rmw_copy_wentry,
    rq_wr_part,
    cfg_rmw_reserve,
    cfg_urgent_age,
    cfg_age_cap,
    bk_open,
    bk_row,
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
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    sc_col_entry,
    sc_col_pos,
    rq_wdata_valid,
    rq_wdata,
    phy_rdata_valid,
    phy_rdata,
    rq_quiet,
    rq_age_err,
    rq_stat_forward,
    rq_stat_merge
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // READ CHUNK FROM RSD_AXI
  input wire axi_rd_valid;
  input wire [RSD_BANK_W-1:0] axi_rd_bank;
  input wire [ROW_W-1:0] axi_rd_row;
  input wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  input wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  output wire rq_rd_ready;
  output wire [ENTRY_W-1:0] rq_rd_entry;  // entry the chunk takes when accepted

  // WRITE CHUNK FROM RSD_AXI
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
  output wire [RSD_AXI_DATA_W-1:0] rq_drain_data;  // one clock after the grant
  input wire axi_free_valid;
  input wire [ENTRY_W-1:0] axi_free_entry;

  // READ-MERGE-WRITE
  input wire rmw_alloc_valid;
  input wire [ENTRY_W-1:0] rmw_alloc_wentry;
  output wire rq_rmw_ready;
  output wire [ENTRY_W-1:0] rq_rmw_rentry;
  output wire [QUEUE_DEPTH-1:0] rq_rmw_done;  // RMW read entries holding all their data
  input wire rmw_copy_valid;
  input wire [ENTRY_W-1:0] rmw_copy_rentry;
  input wire [ENTRY_W-1:0] rmw_copy_wentry;
  output wire [QUEUE_DEPTH-1:0] rq_wr_part;  // write entries with unfilled partial columns and no RMW read
  input wire [ENTRY_W:0] cfg_rmw_reserve;

  // AGE
  input wire [RSD_AGE_W-1:0] cfg_urgent_age;
  input wire [RSD_AGE_W-1:0] cfg_age_cap;

  // OPEN ROWS FROM RSD_BANK
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS*ROW_W-1:0] bk_row;

  // ENTRY STATE TO RSD_SCHED
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  output wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  output wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;  // [i*QUEUE_DEPTH+j]: j older than i
  output wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  output wire [QUEUE_DEPTH-1:0] rq_rd_rmw;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  output wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  output wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  output wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  output wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;  // positions the scheduler leaves free next clock

  // COMMANDS ON THE PHY PORT THIS CLOCK
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;
  input wire [ROW_W-1:0] sc_row_row;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  input wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  input wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;

  // PHY DATA
  output wire [RSD_NUM_SLOTS-1:0] rq_wdata_valid;
  output wire [RSD_NUM_SLOTS*RSD_COL_DATA_W-1:0] rq_wdata;
  input wire [RSD_NUM_SLOTS-1:0] phy_rdata_valid;
  input wire [RSD_NUM_SLOTS*RSD_COL_DATA_W-1:0] phy_rdata;

  // STATUS
  output wire rq_quiet;  // no write data owed and no read data outstanding
  output wire rq_age_err;  // an entry passed the age cap
  output wire rq_stat_forward;
  output wire rq_stat_merge;

endmodule
