package rsd_slot_pkg;

  // CAUSES OF AN EMPTY COLUMN SLOT
  // An empty slot takes the cause of the queued column of the current direction that got furthest
  // towards issue, in the order refresh, row miss, tFAW or tRRD, turnaround, bank group and ready.
  // A ready column that still found the slot empty counts as other. The channel stop comes before
  // everything and an empty queue before the column checks.
  typedef enum int {
    CAUSE_STOP,
    CAUSE_EMPTY,
    CAUSE_REFRESH,
    CAUSE_ROW_MISS,
    CAUSE_FAW_RRD,
    CAUSE_TURNAROUND,
    CAUSE_BANK_GROUP,
    CAUSE_OTHER,
    NUM_CAUSES
  } cause_t;

  // Finer counts inside some causes
  typedef enum int {
    DETAIL_EMPTY_BLOCKED,  // entries wait, but on hazards or RMW fills only
    DETAIL_TURN_MODE,  // only the other direction has columns
    DETAIL_MISS_CLOSE,  // the bank is being closed or opened in this clock
    DETAIL_MISS_RCD,  // row open, tRCD running
    DETAIL_OTHER_PIPELINE,  // the ready column was not a row hit three clocks earlier
    DETAIL_OTHER_HOLD,  // its column position is held for a forwarding copy
    NUM_DETAILS
  } detail_t;

  localparam int NUM_PC = 2;

  longint unsigned slots[NUM_PC];
  longint unsigned empty[NUM_PC];
  longint unsigned cause_count[NUM_PC][NUM_CAUSES];
  longint unsigned detail_count[NUM_PC][NUM_DETAILS];

  function automatic void clear();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      slots[pc] = 0;
      empty[pc] = 0;
      for (int c = 0; c < NUM_CAUSES; c++) cause_count[pc][c] = 0;
      for (int d = 0; d < NUM_DETAILS; d++) detail_count[pc][d] = 0;
    end
  endfunction

  function automatic string cause_name(int cause);
    case (cause)
      CAUSE_STOP: return "stop";
      CAUSE_EMPTY: return "no_candidate";
      CAUSE_REFRESH: return "refresh";
      CAUSE_ROW_MISS: return "row_miss";
      CAUSE_FAW_RRD: return "faw_rrd";
      CAUSE_TURNAROUND: return "turnaround";
      CAUSE_BANK_GROUP: return "bank_group";
      default: return "other";
    endcase
  endfunction

  function automatic longint unsigned cause_sum(int pc);
    longint unsigned sum = 0;
    for (int c = 0; c < NUM_CAUSES; c++) sum += cause_count[pc][c];
    return sum;
  endfunction

  function automatic real share(longint unsigned part, longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // One line per PC, each cause as a share of all slots of the window.
  function automatic string summary(int pc);
    string line;
    line = $sformatf("pc%0d slots %0d empty %0d (%0.2f%%):", pc, slots[pc], empty[pc],
                     share(empty[pc], slots[pc]));
    for (int c = 0; c < NUM_CAUSES; c++)
    line = {line, $sformatf(" %s %0.2f", cause_name(c), share(cause_count[pc][c], slots[pc]))};
    line = {
      line,
      $sformatf(
          " | blocked %0.2f mode %0.2f closing %0.2f trcd %0.2f pipeline %0.2f hold %0.2f",
          share(detail_count[pc][DETAIL_EMPTY_BLOCKED], slots[pc]),
          share(detail_count[pc][DETAIL_TURN_MODE], slots[pc]),
          share(detail_count[pc][DETAIL_MISS_CLOSE], slots[pc]),
          share(detail_count[pc][DETAIL_MISS_RCD], slots[pc]),
          share(detail_count[pc][DETAIL_OTHER_PIPELINE], slots[pc]),
          share(detail_count[pc][DETAIL_OTHER_HOLD], slots[pc])
      )
    };
    return line;
  endfunction

endpackage

// Counts the empty column slots of a pseudo-channel by cause.
module rsd_slot_monitor #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic init_stop,
    input logic bk_in_sr,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row,
    input logic [3:0] rq_hold_pos,
    input logic [NUM_BANKS-1:0] ref_hold,
    input logic ref_req_valid,
    input logic [2:0] ref_req_cmd,
    input logic [5:0] ref_req_bank,
    input logic ref_req_forced,
    input logic sc_write_mode,
    input logic sc_ref_ack,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [5:0] sc_row_bank,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [11:0] sc_col_bank,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos,
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS*ROW_W-1:0] bk_row,
    input logic [NUM_BANKS-1:0] bank_act_ready,
    input logic [1:0] channel_col_ready,
    input logic [1:0] wtrs_ready,
    input logic [1:0] rtw_ready,
    input logic [7:0] bg_col_ready,
    input logic [7:0] bg_wtr_ready,
    input logic [3:0] bg_rrd_ready,
    input logic act_channel_ready,
    input logic rrefd_ready
);

  import rsd_slot_pkg::*;

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int SLOTS = 2;
  localparam int COLS = 4;
  localparam int HISTORY = 3;  // clocks from the queue to the port
  localparam logic [2:0] CMD_ACT = 3'd0;
  localparam logic [2:0] CMD_PRE = 3'd1;
  localparam logic [2:0] CMD_PREA = 3'd2;
  localparam logic [2:0] CMD_REFPB = 3'd3;

  // Column rank of a queued entry, in the order it passes the checks
  localparam int RANK_REFRESH = 1;
  localparam int RANK_ROW_MISS = 2;
  localparam int RANK_FAW_RRD = 3;
  localparam int RANK_TURNAROUND = 4;
  localparam int RANK_BANK_GROUP = 5;
  localparam int RANK_READY = 6;

  int pc_index;

  initial begin
    string path;
    path = $sformatf("%m");
    pc_index = 0;
    for (int i = 0; i + 7 <= path.len(); i++) if (path.substr(i, i + 6) == "g_pc[1]") pc_index = 1;
  end

  // tRCD per bank and slot, and running refreshes, inside the bank entries
  logic [2*NUM_BANKS-1:0] rcd_ready;
  logic [NUM_BANKS-1:0] bank_refresh_busy;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rcd
    assign rcd_ready[b]           = u_bank.g_bank[b].col_ready[0];
    assign rcd_ready[NUM_BANKS+b] = u_bank.g_bank[b].col_ready[1];
    assign bank_refresh_busy[b]   = u_bank.g_bank[b].u_entry.refresh_busy;
  end

  // BANK STATE OF THIS CLOCK
  // rsd_bank gives state and readiness for the next clock, so both are registered here.
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_BANKS*ROW_W-1:0] row_q;
  logic [NUM_BANKS-1:0] refresh_q;
  logic [NUM_BANKS-1:0] act_ready_q;
  logic [2*NUM_BANKS-1:0] rcd_q;
  logic [1:0] channel_q;
  logic [1:0] wtrs_q;
  logic [1:0] rtw_q;
  logic [7:0] bg_col_q;
  logic [7:0] bg_wtr_q;
  logic [3:0] bg_rrd_q;
  logic act_channel_q;
  logic rrefd_q;
  logic in_sr_q;
  logic [HISTORY-1:0] mode_q;  // [0] is last clock
  logic [QUEUE_DEPTH-1:0] rd_hit_history[HISTORY];
  logic [QUEUE_DEPTH-1:0] wr_hit_history[HISTORY];

  // Row hit of a queued entry in this clock
  function automatic bit hit(int bank, logic [ROW_W-1:0] row);
    return open_q[bank] && (row_q[bank*ROW_W+:ROW_W] == row);
  endfunction

  // How far one queued entry gets towards a column command in the given slot
  function automatic int entry_rank(bit write, int entry, int slot, output int detail);
    int bank = write ? int'(rq_wr_bank[entry*6+:6]) : int'(rq_rd_bank[entry*6+:6]);
    logic [ROW_W-1:0] row = write ? rq_wr_row[entry*ROW_W+:ROW_W] : rq_rd_row[entry*ROW_W+:ROW_W];
    logic [3:0] columns = write ? rq_wr_issue[entry*4+:4] : rq_rd_issue[entry*4+:4];
    int group = (bank >> 2) & 3;
    int other = 1 - slot;
    bit row_cmd_here = sc_row_valid && (sc_row_cmd == CMD_PREA ||
        ((sc_row_cmd == CMD_ACT || sc_row_cmd == CMD_PRE || sc_row_cmd == CMD_REFPB) &&
         int'(sc_row_bank) == bank));
    bit forced_here = ref_req_valid && ref_req_forced && (ref_req_cmd == CMD_PREA ||
        ((ref_req_cmd == CMD_PRE || ref_req_cmd == CMD_REFPB) && int'(ref_req_bank) == bank));
    detail = -1;

    // Columns on the port leave the queue at the next clock
    for (int s = 0; s < SLOTS; s++)
    if (sc_col_valid[s] && sc_col_write[s] == write && int'(sc_col_entry[s*ENTRY_W+:ENTRY_W]) == entry)
      columns[sc_col_pos[s*2+:2]] = 1'b0;
    if (columns == 0) return 0;

    if (ref_hold[bank] || refresh_q[bank] || !channel_q[slot] || forced_here ||
        (row_cmd_here && sc_ref_ack))
      return RANK_REFRESH;
    if (row_cmd_here) begin
      detail = DETAIL_MISS_CLOSE;
      return RANK_ROW_MISS;
    end
    if (!hit(bank, row)) begin
      if (!open_q[bank] && act_ready_q[bank] && !(act_channel_q && bg_rrd_q[group] && rrefd_q))
        return RANK_FAW_RRD;
      return RANK_ROW_MISS;
    end
    if (!rcd_q[slot*NUM_BANKS+bank]) begin
      detail = DETAIL_MISS_RCD;
      return RANK_ROW_MISS;
    end
    if (write ? !rtw_q[slot] : !(wtrs_q[slot] && bg_wtr_q[group*2+slot])) return RANK_TURNAROUND;
    if (sc_col_valid[other] && int'(sc_col_bank[other*6+2+:2]) == group) return RANK_BANK_GROUP;
    if (sc_col_valid[other]) columns[sc_col_pos[other*2+:2]] = 1'b0;
    if (!bg_col_q[group*2+slot] || columns == 0) return RANK_BANK_GROUP;
    if ((columns & ~rq_hold_pos) == 0) begin
      detail = DETAIL_OTHER_HOLD;
      return RANK_READY;
    end
    if (!(write ? wr_hit_history[HISTORY-1][entry] : rd_hit_history[HISTORY-1][entry]))
      detail = DETAIL_OTHER_PIPELINE;
    return RANK_READY;
  endfunction

  // Cause of one empty slot
  function automatic int slot_cause(int slot, output int detail);
    bit write = mode_q[HISTORY-2];  // the mode behind this clock's grants
    bit any_issue = (|rq_rd_issue) || (|rq_wr_issue);
    bit any_pend = (|rq_rd_pend) || (|rq_wr_pend);
    int best = 0;
    int best_detail = -1;
    int other_rank = 0;
    detail = -1;
    if (init_stop || in_sr_q) return CAUSE_STOP;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      int rank, entry_detail;
      rank = entry_rank(write, entry, slot, entry_detail);
      if (rank > best) begin
        best = rank;
        best_detail = entry_detail;
      end
      if (best == 0) begin
        int unused;
        if (entry_rank(!write, entry, slot, unused) > 0) other_rank = 1;
      end
    end
    detail = best_detail;
    case (best)
      0: begin
        if (other_rank != 0) begin
          detail = DETAIL_TURN_MODE;
          return CAUSE_TURNAROUND;
        end
        if (any_pend && !any_issue) detail = DETAIL_EMPTY_BLOCKED;
        return CAUSE_EMPTY;
      end
      RANK_REFRESH: return CAUSE_REFRESH;
      RANK_ROW_MISS: return CAUSE_ROW_MISS;
      RANK_FAW_RRD: return CAUSE_FAW_RRD;
      RANK_TURNAROUND: return CAUSE_TURNAROUND;
      RANK_BANK_GROUP: return CAUSE_BANK_GROUP;
      default: return CAUSE_OTHER;
    endcase
  endfunction

  // COUNTING
  // The empty slots are counted from the port and the causes from the queue, and the test compares
  // the two sums.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slots[pc_index]++;
        if (!sc_col_valid[slot]) begin
          int cause, detail;
          empty[pc_index]++;
          cause = slot_cause(slot, detail);
          cause_count[pc_index][cause]++;
          if (detail >= 0) detail_count[pc_index][detail]++;
        end
      end
    end
  end

  // Registers of this clock's state, for the next
  always @(posedge clk) begin
    open_q <= bk_open;
    row_q <= bk_row;
    refresh_q <= bank_refresh_busy;
    act_ready_q <= bank_act_ready;
    rcd_q <= rcd_ready;
    channel_q <= channel_col_ready;
    wtrs_q <= wtrs_ready;
    rtw_q <= rtw_ready;
    bg_col_q <= bg_col_ready;
    bg_wtr_q <= bg_wtr_ready;
    bg_rrd_q <= bg_rrd_ready;
    act_channel_q <= act_channel_ready;
    rrefd_q <= rrefd_ready;
    in_sr_q <= bk_in_sr;
    mode_q <= {mode_q[HISTORY-2:0], sc_write_mode};
    for (int k = HISTORY - 1; k > 0; k--) begin
      rd_hit_history[k] <= rd_hit_history[k-1];
      wr_hit_history[k] <= wr_hit_history[k-1];
    end
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      rd_hit_history[0][entry] <= (|rq_rd_issue[entry*4+:4]) &&
          hit(int'(rq_rd_bank[entry*6+:6]), rq_rd_row[entry*ROW_W+:ROW_W]);
      wr_hit_history[0][entry] <= (|rq_wr_issue[entry*4+:4]) &&
          hit(int'(rq_wr_bank[entry*6+:6]), rq_wr_row[entry*ROW_W+:ROW_W]);
    end
  end

endmodule

bind rsd_pc rsd_slot_monitor #(
    .NUM_BANKS  (NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROW_W      (ROW_W)
) u_rsd_slot_monitor (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_stop        (init_stop),
    .bk_in_sr         (bk_in_sr),
    .rq_rd_pend       (rq_rd_pend),
    .rq_wr_pend       (rq_wr_pend),
    .rq_rd_issue      (rq_rd_issue),
    .rq_wr_issue      (rq_wr_issue),
    .rq_rd_bank       (rq_rd_bank),
    .rq_wr_bank       (rq_wr_bank),
    .rq_rd_row        (rq_rd_row),
    .rq_wr_row        (rq_wr_row),
    .rq_hold_pos      (rq_hold_pos),
    .ref_hold         (ref_hold),
    .ref_req_valid    (ref_req_valid),
    .ref_req_cmd      (ref_req_cmd),
    .ref_req_bank     (ref_req_bank),
    .ref_req_forced   (ref_req_forced),
    .sc_write_mode    (sc_write_mode),
    .sc_ref_ack       (sc_ref_ack),
    .sc_row_valid     (sc_row_valid),
    .sc_row_cmd       (sc_row_cmd),
    .sc_row_bank      (sc_row_bank),
    .sc_col_valid     (sc_col_valid),
    .sc_col_write     (sc_col_write),
    .sc_col_bank      (sc_col_bank),
    .sc_col_entry     (sc_col_entry),
    .sc_col_pos       (sc_col_pos),
    .bk_open          (bk_open),
    .bk_row           (bk_row),
    .bank_act_ready   (u_bank.bank_act_ready),
    .channel_col_ready(u_bank.channel_col_ready),
    .wtrs_ready       (u_bank.wtrs_ready),
    .rtw_ready        (u_bank.rtw_ready),
    .bg_col_ready     (u_bank.bg_col_ready),
    .bg_wtr_ready     (u_bank.bg_wtr_ready),
    .bg_rrd_ready     (u_bank.bg_rrd_ready),
    .act_channel_ready(u_bank.act_channel_ready),
    .rrefd_ready      (u_bank.rrefd_ready)
);
