// Refresh and update holds between the queues and the scheduler of one pseudo-channel.
module rsd_pc_hold #(
    parameter integer NUM_BANKS   = 48,
    parameter integer QUEUE_DEPTH = 32
) (
    ref_hold,
    ref_sr_busy,
    age_update_hold,
    rq_rd_bank,
    rq_rd_pend,
    rq_rd_issue,
    rq_wr_bank,
    rq_wr_pend,
    rq_wr_issue,
    age_hold,
    sched_rd_pend,
    sched_rd_issue,
    sched_wr_pend,
    sched_wr_issue
);

  `include "rsd_defs.vh"

  localparam integer BANK_SPACE = 1 << RSD_BANK_W;
  localparam integer COLS_W = QUEUE_DEPTH * RSD_CHUNK_COLS;

  // HOLDS
  input wire [NUM_BANKS-1:0] ref_hold;
  input wire ref_sr_busy;
  input wire age_update_hold;

  // QUEUE ENTRIES
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [COLS_W-1:0] rq_rd_pend;
  input wire [COLS_W-1:0] rq_rd_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  input wire [COLS_W-1:0] rq_wr_pend;
  input wire [COLS_W-1:0] rq_wr_issue;

  // TO THE QUEUES AND THE SCHEDULER
  output wire age_hold;
  output wire [COLS_W-1:0] sched_rd_pend;
  output wire [COLS_W-1:0] sched_rd_issue;
  output wire [COLS_W-1:0] sched_wr_pend;
  output wire [COLS_W-1:0] sched_wr_issue;

  // AGE HOLD
  // Queued requests do not age during an update or from SRE to the end of tXS after SRX. The hold
  // is not registered, so the clocks left out are exactly those of the port events.
  assign age_hold = age_update_hold || ref_sr_busy;

  // HELD BANKS
  // Entries of a bank that refresh holds are hidden from the scheduler, so no row opens for them
  // and the refresh unit's PRE and REFpb find the bank free.
  wire [BANK_SPACE-1:0] hold_by_index = {{(BANK_SPACE - NUM_BANKS) {1'b0}}, ref_hold};

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_hold
      wire rd_held = hold_by_index[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]];
      wire wr_held = hold_by_index[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]];
      assign sched_rd_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          rd_held ? {RSD_CHUNK_COLS{1'b0}} : rq_rd_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign sched_rd_issue[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          rd_held ? {RSD_CHUNK_COLS{1'b0}} : rq_rd_issue[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign sched_wr_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          wr_held ? {RSD_CHUNK_COLS{1'b0}} : rq_wr_pend[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign sched_wr_issue[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] =
          wr_held ? {RSD_CHUNK_COLS{1'b0}} : rq_wr_issue[entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
    end
  endgenerate

endmodule
