// Stage 1 of the scheduler, registering entry state and bank readiness.
module rsd_sched_state #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    cfg_idle_close,
    write_mode,
    rq_rd_pend,
    rq_rd_issue,
    rq_rd_bank,
    rq_rd_row,
    rq_rd_chunk,
    rq_rd_hit,
    rq_rd_older,
    rq_rd_urgent,
    rq_wr_pend,
    rq_wr_issue,
    rq_wr_bank,
    rq_wr_row,
    rq_wr_chunk,
    rq_wr_hit,
    rq_wr_older,
    rq_wr_urgent,
    bk_open,
    bk_idle,
    bk_pre_ok,
    sc_col_valid,
    sc_col_bank,
    port_rd_mask,
    port_wr_mask,
    rd_issue_s1,
    rd_pend_s1,
    rd_bank_s1,
    rd_row_s1,
    rd_chunk_s1,
    rd_hit_s1,
    rd_urgent_s1,
    rd_act_s1,
    rd_pre_s1,
    rd_alive_s1,
    rd_keep_s1,
    rd_ahead_s1,
    wr_issue_s1,
    wr_pend_s1,
    wr_bank_s1,
    wr_row_s1,
    wr_chunk_s1,
    wr_hit_s1,
    wr_urgent_s1,
    wr_act_s1,
    wr_pre_s1,
    wr_alive_s1,
    wr_keep_s1,
    wr_ahead_s1,
    idle_valid_s1,
    idle_bank_s1,
    urgent_row_s1,
    rd_urgent_wait_s1,
    wr_urgent_wait_s1
);

  `include "rsd_defs.vh"

  localparam integer NUM_CODES = 1 << RSD_BANK_W;

  input wire clk;
  input wire rst_n;
  input wire [RSD_TIMER_W-1:0] cfg_idle_close;  // clocks before an idle row closes, 0 disables
  input wire write_mode;

  // ENTRY STATE FROM RSD_RQ
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  input wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  input wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  input wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  input wire [QUEUE_DEPTH-1:0] rq_wr_urgent;

  // BANK STATE AND LEGALITY
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS-1:0] bk_idle;  // closed, and the bank's own timers allow an ACT
  input wire [NUM_BANKS-1:0] bk_pre_ok;

  // COLUMN COMMANDS ON THE PORT
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] port_rd_mask;  // columns on the port
  input wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] port_wr_mask;

  // READ ENTRIES
  output reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_issue_s1;
  output reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_pend_s1;  // columns not yet on the port
  output reg [QUEUE_DEPTH*RSD_BANK_W-1:0] rd_bank_s1;
  output reg [QUEUE_DEPTH*ROW_W-1:0] rd_row_s1;
  output reg [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rd_chunk_s1;
  output reg [QUEUE_DEPTH-1:0] rd_hit_s1;
  output reg [QUEUE_DEPTH-1:0] rd_urgent_s1;
  output reg [QUEUE_DEPTH-1:0] rd_act_s1;  // needs an ACT that is legal
  output reg [QUEUE_DEPTH-1:0] rd_pre_s1;  // needs a PRE that is legal
  output reg [QUEUE_DEPTH-1:0] rd_alive_s1;  // issuable and not held off by a write hit
  output reg [QUEUE_DEPTH-1:0] rd_keep_s1;  // another entry hits the same row
  output reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rd_ahead_s1;  // [i*QUEUE_DEPTH+j]: j goes first

  // WRITE ENTRIES
  output reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_issue_s1;
  output reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_pend_s1;
  output reg [QUEUE_DEPTH*RSD_BANK_W-1:0] wr_bank_s1;
  output reg [QUEUE_DEPTH*ROW_W-1:0] wr_row_s1;
  output reg [QUEUE_DEPTH*RSD_CHUNK_W-1:0] wr_chunk_s1;
  output reg [QUEUE_DEPTH-1:0] wr_hit_s1;
  output reg [QUEUE_DEPTH-1:0] wr_urgent_s1;
  output reg [QUEUE_DEPTH-1:0] wr_act_s1;
  output reg [QUEUE_DEPTH-1:0] wr_pre_s1;
  output reg [QUEUE_DEPTH-1:0] wr_alive_s1;
  output reg [QUEUE_DEPTH-1:0] wr_keep_s1;
  output reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] wr_ahead_s1;

  // IDLE ROW TO CLOSE
  output reg idle_valid_s1;
  output reg [RSD_BANK_W-1:0] idle_bank_s1;

  // URGENT ROW COMMAND
  output reg urgent_row_s1;  // an urgent entry needs an ACT or a PRE

  // URGENT ENTRIES FOR THE MODE
  output reg rd_urgent_wait_s1;  // an urgent read has a column off the port
  output reg wr_urgent_wait_s1;

  // BANK FLAGS OVER ALL BANK CODES
  wire [NUM_CODES-1:0] open_pad;
  wire [NUM_CODES-1:0] idle_pad;
  wire [NUM_CODES-1:0] pre_ok_pad;

  assign open_pad   = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_open};
  assign idle_pad   = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_idle};
  assign pre_ok_pad = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_pre_ok};

  // Issuable entries
  wire [QUEUE_DEPTH-1:0] rd_issue_any;
  wire [QUEUE_DEPTH-1:0] wr_issue_any;
  wire [QUEUE_DEPTH-1:0] rd_pend_any;
  wire [QUEUE_DEPTH-1:0] wr_pend_any;

  genvar gentry;
  generate
    for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_issue_any
      assign rd_issue_any[gentry] = |rq_rd_issue[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign wr_issue_any[gentry] = |rq_wr_issue[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign rd_pend_any[gentry]  = |rq_rd_pend[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
      assign wr_pend_any[gentry]  = |rq_wr_pend[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS];
    end
  endgenerate

  // Bank summaries
  reg [NUM_CODES-1:0] bank_rd_hit;  // an issuable read hits the open row
  reg [NUM_CODES-1:0] bank_wr_hit;
  reg [NUM_CODES-1:0] bank_rd_any;  // an issuable read waits
  reg [NUM_CODES-1:0] bank_wr_any;
  reg [NUM_CODES-1:0] bank_urgent;  // an issuable urgent entry waits
  reg [NUM_CODES-1:0] bank_rd_urgent_hit;
  reg [NUM_CODES-1:0] bank_wr_urgent_hit;
  reg [NUM_CODES-1:0] bank_urgent_miss;  // an issuable urgent entry needs another row
  integer entry;

  always @* begin
    bank_rd_hit = {NUM_CODES{1'b0}};
    bank_wr_hit = {NUM_CODES{1'b0}};
    bank_rd_any = {NUM_CODES{1'b0}};
    bank_wr_any = {NUM_CODES{1'b0}};
    bank_urgent = {NUM_CODES{1'b0}};
    bank_rd_urgent_hit = {NUM_CODES{1'b0}};
    bank_wr_urgent_hit = {NUM_CODES{1'b0}};
    bank_urgent_miss = {NUM_CODES{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (rd_issue_any[entry] && rq_rd_hit[entry]) begin
        bank_rd_hit[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (wr_issue_any[entry] && rq_wr_hit[entry]) begin
        bank_wr_hit[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (rd_issue_any[entry]) begin
        bank_rd_any[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (wr_issue_any[entry]) begin
        bank_wr_any[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (rd_issue_any[entry] && rq_rd_urgent[entry]) begin
        bank_urgent[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (wr_issue_any[entry] && rq_wr_urgent[entry]) begin
        bank_urgent[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (rd_issue_any[entry] && rq_rd_urgent[entry] && rq_rd_hit[entry]) begin
        bank_rd_urgent_hit[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (wr_issue_any[entry] && rq_wr_urgent[entry] && rq_wr_hit[entry]) begin
        bank_wr_urgent_hit[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (rd_issue_any[entry] && rq_rd_urgent[entry] && !rq_rd_hit[entry]) begin
        bank_urgent_miss[rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
      if (wr_issue_any[entry] && rq_wr_urgent[entry] && !rq_wr_hit[entry]) begin
        bank_urgent_miss[rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W]] = 1'b1;
      end
    end
  end

  // Banks whose open row one or more queued entries still need
  wire [NUM_CODES-1:0] bank_hit_pend;
  wire [NUM_CODES-1:0] bank_keep;  // more than one entry
  genvar gcode;

  generate
    for (gcode = 0; gcode < NUM_CODES; gcode = gcode + 1) begin : g_keep
      wire [2*QUEUE_DEPTH-1:0] hit_pend;
      for (gentry = 0; gentry < QUEUE_DEPTH; gentry = gentry + 1) begin : g_entry
        assign hit_pend[gentry] = rq_rd_hit[gentry] &
            (|rq_rd_pend[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]) &
            (rq_rd_bank[gentry*RSD_BANK_W+:RSD_BANK_W] == gcode);
        assign hit_pend[QUEUE_DEPTH+gentry] = rq_wr_hit[gentry] &
            (|rq_wr_pend[gentry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS]) &
            (rq_wr_bank[gentry*RSD_BANK_W+:RSD_BANK_W] == gcode);
      end

      rsd_sched_many #(
          .WIDTH(2 * QUEUE_DEPTH)
      ) u_many (
          .bits(hit_pend),
          .any (bank_hit_pend[gcode]),
          .many(bank_keep[gcode])
      );
    end
  endgenerate

  // Idle timers of open rows
  reg [NUM_BANKS*RSD_TIMER_W-1:0] idle_q;
  reg [NUM_BANKS-1:0] idle_expired;
  reg [NUM_BANKS*RSD_TIMER_W-1:0] idle_next;
  reg idle_found;
  reg [RSD_BANK_W-1:0] idle_bank;
  integer bank;

  always @* begin
    idle_found = 1'b0;
    idle_bank  = {RSD_BANK_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      idle_expired[bank] = bk_open[bank] & bk_pre_ok[bank] & (cfg_idle_close != 0) &
          (idle_q[bank*RSD_TIMER_W+:RSD_TIMER_W] >= cfg_idle_close) &
          ~bank_hit_pend[bank];
      if (!bk_open[bank] || (sc_col_valid[0] && (sc_col_bank[RSD_BANK_W-1:0] == bank[RSD_BANK_W-1:0])) ||
          (sc_col_valid[1] && (sc_col_bank[RSD_BANK_W+:RSD_BANK_W] == bank[RSD_BANK_W-1:0]))) begin
        idle_next[bank*RSD_TIMER_W+:RSD_TIMER_W] = {RSD_TIMER_W{1'b0}};
      end else if (&idle_q[bank*RSD_TIMER_W+:RSD_TIMER_W]) begin
        idle_next[bank*RSD_TIMER_W+:RSD_TIMER_W] = idle_q[bank*RSD_TIMER_W+:RSD_TIMER_W];
      end else begin
        idle_next[bank*RSD_TIMER_W+:RSD_TIMER_W] = idle_q[bank*RSD_TIMER_W+:RSD_TIMER_W] + 1'b1;
      end
    end
    for (bank = NUM_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (idle_expired[bank]) begin
        idle_found = 1'b1;
        idle_bank  = bank[RSD_BANK_W-1:0];
      end
    end
  end

  // Priority matrices
  // Urgent entries go first, then age. Bit [i*QUEUE_DEPTH+j] set means entry j
  // goes before entry i. rsd_rq allocates an RMW read before every read chunk
  // accepted after the write chunk it fills, and gives it its write's age, so
  // within a direction this rank follows the column order and no column waits
  // for an entry of its own direction ranked behind it.
  reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rd_ahead_d;
  reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] wr_ahead_d;
  integer row_entry;
  integer col_entry;

  always @* begin
    for (row_entry = 0; row_entry < QUEUE_DEPTH; row_entry = row_entry + 1) begin
      for (col_entry = 0; col_entry < QUEUE_DEPTH; col_entry = col_entry + 1) begin
        if (row_entry == col_entry) begin
          rd_ahead_d[row_entry*QUEUE_DEPTH+col_entry] = 1'b0;
          wr_ahead_d[row_entry*QUEUE_DEPTH+col_entry] = 1'b0;
        end else begin
          rd_ahead_d[row_entry*QUEUE_DEPTH+col_entry] =
              (rq_rd_urgent[col_entry] & ~rq_rd_urgent[row_entry]) |
              ((rq_rd_urgent[col_entry] ~^ rq_rd_urgent[row_entry]) &
               rq_rd_older[row_entry*QUEUE_DEPTH+col_entry]);
          wr_ahead_d[row_entry*QUEUE_DEPTH+col_entry] =
              (rq_wr_urgent[col_entry] & ~rq_wr_urgent[row_entry]) |
              ((rq_wr_urgent[col_entry] ~^ rq_wr_urgent[row_entry]) &
               rq_wr_older[row_entry*QUEUE_DEPTH+col_entry]);
        end
      end
    end
  end

  // Urgent entries ranked ahead of each entry on its bank
  // A hit still counts while its columns wait for a hazard or a fill, which always
  // concern the same row, so the row of the oldest urgent entry is never closed under it.
  // Such a column waits only for the other direction or for an entry ranked ahead of it,
  // never for an entry that this rule holds back.
  reg [QUEUE_DEPTH-1:0] rd_older_hit;
  reg [QUEUE_DEPTH-1:0] rd_older_miss;
  reg [QUEUE_DEPTH-1:0] wr_older_hit;
  reg [QUEUE_DEPTH-1:0] wr_older_miss;
  reg rd_same_bank;
  reg wr_same_bank;
  integer own_entry;
  integer other_entry;

  always @* begin
    for (own_entry = 0; own_entry < QUEUE_DEPTH; own_entry = own_entry + 1) begin
      rd_older_hit[own_entry]  = 1'b0;
      rd_older_miss[own_entry] = 1'b0;
      wr_older_hit[own_entry]  = 1'b0;
      wr_older_miss[own_entry] = 1'b0;
      for (other_entry = 0; other_entry < QUEUE_DEPTH; other_entry = other_entry + 1) begin
        rd_same_bank = rq_rd_bank[own_entry*RSD_BANK_W+:RSD_BANK_W] ==
            rq_rd_bank[other_entry*RSD_BANK_W+:RSD_BANK_W];
        wr_same_bank = rq_wr_bank[own_entry*RSD_BANK_W+:RSD_BANK_W] ==
            rq_wr_bank[other_entry*RSD_BANK_W+:RSD_BANK_W];
        if (rd_ahead_d[own_entry*QUEUE_DEPTH+other_entry] && rq_rd_urgent[other_entry]) begin
          if (rd_same_bank && rq_rd_hit[other_entry] && rd_pend_any[other_entry]) begin
            rd_older_hit[own_entry] = 1'b1;
          end
          if (rd_same_bank && !rq_rd_hit[other_entry] && rd_issue_any[other_entry]) begin
            rd_older_miss[own_entry] = 1'b1;
          end
        end
        if (wr_ahead_d[own_entry*QUEUE_DEPTH+other_entry] && rq_wr_urgent[other_entry]) begin
          if (wr_same_bank && rq_wr_hit[other_entry] && wr_pend_any[other_entry]) begin
            wr_older_hit[own_entry] = 1'b1;
          end
          if (wr_same_bank && !rq_wr_hit[other_entry] && wr_issue_any[other_entry]) begin
            wr_older_miss[own_entry] = 1'b1;
          end
        end
      end
    end
  end

  // Per-entry row needs and column readiness
  // A non-urgent entry opens no row in a bank where an urgent entry waits. An urgent entry may
  // close a row that still has hits, unless an older urgent entry of its direction hits it, or an
  // urgent entry of the other direction hits it while the mode serves that direction.
  // Columns of non-urgent entries, and of urgent entries ranked behind an urgent miss of their
  // direction, stay off a bank whose urgent entry needs a PRE, because a row-hit stream would
  // otherwise push tRTP or write recovery out for as long as it lasts.
  // An ACT candidate needs only its own bank closed and ready. tRRD, tFAW and tRREFD are left
  // to the recheck in stage 3, because a filter here would hold every ACT candidate back for
  // two clocks after each of those windows ends.
  // Hits of the other direction do not keep a row open against a miss of the current mode.
  // A row held only by queued writes would otherwise stall the reads of another row in that
  // bank until the next write drain, and their AXI IDs behind them. For the same reason the
  // other direction opens no row in a bank where the current mode has entries waiting.
  reg [QUEUE_DEPTH-1:0] rd_act_d;
  reg [QUEUE_DEPTH-1:0] rd_pre_d;
  reg [QUEUE_DEPTH-1:0] rd_alive_d;
  reg [QUEUE_DEPTH-1:0] rd_keep_d;
  reg [QUEUE_DEPTH-1:0] wr_act_d;
  reg [QUEUE_DEPTH-1:0] wr_pre_d;
  reg [QUEUE_DEPTH-1:0] wr_alive_d;
  reg [QUEUE_DEPTH-1:0] wr_keep_d;
  reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rd_col_hold_d;
  reg [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] wr_col_hold_d;
  reg [RSD_BANK_W-1:0] rd_code;
  reg [RSD_BANK_W-1:0] wr_code;
  integer entry_index;

  always @* begin
    for (entry_index = 0; entry_index < QUEUE_DEPTH; entry_index = entry_index + 1) begin
      rd_code = rq_rd_bank[entry_index*RSD_BANK_W+:RSD_BANK_W];
      wr_code = rq_wr_bank[entry_index*RSD_BANK_W+:RSD_BANK_W];

      rd_act_d[entry_index] = rd_issue_any[entry_index] & idle_pad[rd_code] &
          (rq_rd_urgent[entry_index] | (~bank_urgent[rd_code] &
          ~(bank_wr_any[rd_code] & write_mode)));
      rd_pre_d[entry_index] = rd_issue_any[entry_index] & open_pad[rd_code] & ~rq_rd_hit[entry_index] &
          pre_ok_pad[rd_code] & (rq_rd_urgent[entry_index] ?
          ~(rd_older_hit[entry_index] | (bank_wr_urgent_hit[rd_code] & write_mode)) :
          ~(bank_rd_hit[rd_code] | (bank_wr_hit[rd_code] & write_mode)));
      rd_alive_d[entry_index] = rd_issue_any[entry_index] &
          (rq_rd_hit[entry_index] | ~bank_wr_hit[rd_code] | ~write_mode);
      rd_keep_d[entry_index] = bank_keep[rd_code];
      rd_col_hold_d[entry_index*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] = {RSD_CHUNK_COLS{
          open_pad[rd_code] &
          (rq_rd_urgent[entry_index] ? rd_older_miss[entry_index] : bank_urgent_miss[rd_code])}};

      wr_act_d[entry_index] = wr_issue_any[entry_index] & idle_pad[wr_code] &
          (rq_wr_urgent[entry_index] | (~bank_urgent[wr_code] &
          ~(bank_rd_any[wr_code] & ~write_mode)));
      wr_pre_d[entry_index] = wr_issue_any[entry_index] & open_pad[wr_code] & ~rq_wr_hit[entry_index] &
          pre_ok_pad[wr_code] & (rq_wr_urgent[entry_index] ?
          ~(wr_older_hit[entry_index] | (bank_rd_urgent_hit[wr_code] & ~write_mode)) :
          ~(bank_wr_hit[wr_code] | (bank_rd_hit[wr_code] & ~write_mode)));
      wr_alive_d[entry_index] = wr_issue_any[entry_index] &
          (rq_wr_hit[entry_index] | ~bank_rd_hit[wr_code] | write_mode);
      wr_keep_d[entry_index] = bank_keep[wr_code];
      wr_col_hold_d[entry_index*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] = {RSD_CHUNK_COLS{
          open_pad[wr_code] &
          (rq_wr_urgent[entry_index] ? wr_older_miss[entry_index] : bank_urgent_miss[wr_code])}};
    end
  end

  // Urgent entries for the mode
  // Take these from the queue before the column holds, because an urgent entry kept off
  // its bank behind an older urgent miss must still hold the mode.
  reg rd_urgent_wait_d;
  reg wr_urgent_wait_d;
  integer wait_entry;

  always @* begin
    rd_urgent_wait_d = 1'b0;
    wr_urgent_wait_d = 1'b0;
    for (wait_entry = 0; wait_entry < QUEUE_DEPTH; wait_entry = wait_entry + 1) begin
      if (rq_rd_urgent[wait_entry] &&
          |(rq_rd_issue[wait_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
            ~port_rd_mask[wait_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS])) begin
        rd_urgent_wait_d = 1'b1;
      end
      if (rq_wr_urgent[wait_entry] &&
          |(rq_wr_issue[wait_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS] &
            ~port_wr_mask[wait_entry*RSD_CHUNK_COLS+:RSD_CHUNK_COLS])) begin
        wr_urgent_wait_d = 1'b1;
      end
    end
  end

  // Unforced refresh waits while an urgent entry needs a row command, because every REFpb
  // restarts tRREFD for the ACT that the urgent entry waits for.
  wire urgent_row_d = |bank_urgent_miss;

  // STAGE 1 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issue_s1       <= {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
      rd_pend_s1        <= {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
      rd_bank_s1        <= {(QUEUE_DEPTH * RSD_BANK_W) {1'b0}};
      rd_row_s1         <= {(QUEUE_DEPTH * ROW_W) {1'b0}};
      rd_chunk_s1       <= {(QUEUE_DEPTH * RSD_CHUNK_W) {1'b0}};
      rd_hit_s1         <= {QUEUE_DEPTH{1'b0}};
      rd_urgent_s1      <= {QUEUE_DEPTH{1'b0}};
      rd_act_s1         <= {QUEUE_DEPTH{1'b0}};
      rd_pre_s1         <= {QUEUE_DEPTH{1'b0}};
      rd_alive_s1       <= {QUEUE_DEPTH{1'b0}};
      rd_keep_s1        <= {QUEUE_DEPTH{1'b0}};
      rd_ahead_s1       <= {(QUEUE_DEPTH * QUEUE_DEPTH) {1'b0}};
      wr_issue_s1       <= {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
      wr_pend_s1        <= {(QUEUE_DEPTH * RSD_CHUNK_COLS) {1'b0}};
      wr_bank_s1        <= {(QUEUE_DEPTH * RSD_BANK_W) {1'b0}};
      wr_row_s1         <= {(QUEUE_DEPTH * ROW_W) {1'b0}};
      wr_chunk_s1       <= {(QUEUE_DEPTH * RSD_CHUNK_W) {1'b0}};
      wr_hit_s1         <= {QUEUE_DEPTH{1'b0}};
      wr_urgent_s1      <= {QUEUE_DEPTH{1'b0}};
      wr_act_s1         <= {QUEUE_DEPTH{1'b0}};
      wr_pre_s1         <= {QUEUE_DEPTH{1'b0}};
      wr_alive_s1       <= {QUEUE_DEPTH{1'b0}};
      wr_keep_s1        <= {QUEUE_DEPTH{1'b0}};
      wr_ahead_s1       <= {(QUEUE_DEPTH * QUEUE_DEPTH) {1'b0}};
      idle_q            <= {(NUM_BANKS * RSD_TIMER_W) {1'b0}};
      idle_valid_s1     <= 1'b0;
      idle_bank_s1      <= {RSD_BANK_W{1'b0}};
      urgent_row_s1     <= 1'b0;
      rd_urgent_wait_s1 <= 1'b0;
      wr_urgent_wait_s1 <= 1'b0;
    end else begin
      rd_issue_s1       <= rq_rd_issue & ~port_rd_mask & ~rd_col_hold_d;
      rd_pend_s1        <= rq_rd_pend & ~port_rd_mask;
      rd_bank_s1        <= rq_rd_bank;
      rd_row_s1         <= rq_rd_row;
      rd_chunk_s1       <= rq_rd_chunk;
      rd_hit_s1         <= rq_rd_hit;
      rd_urgent_s1      <= rq_rd_urgent;
      rd_act_s1         <= rd_act_d;
      rd_pre_s1         <= rd_pre_d;
      rd_alive_s1       <= rd_alive_d;
      rd_keep_s1        <= rd_keep_d;
      rd_ahead_s1       <= rd_ahead_d;
      wr_issue_s1       <= rq_wr_issue & ~port_wr_mask & ~wr_col_hold_d;
      wr_pend_s1        <= rq_wr_pend & ~port_wr_mask;
      wr_bank_s1        <= rq_wr_bank;
      wr_row_s1         <= rq_wr_row;
      wr_chunk_s1       <= rq_wr_chunk;
      wr_hit_s1         <= rq_wr_hit;
      wr_urgent_s1      <= rq_wr_urgent;
      wr_act_s1         <= wr_act_d;
      wr_pre_s1         <= wr_pre_d;
      wr_alive_s1       <= wr_alive_d;
      wr_keep_s1        <= wr_keep_d;
      wr_ahead_s1       <= wr_ahead_d;
      idle_q            <= idle_next;
      idle_valid_s1     <= idle_found;
      idle_bank_s1      <= idle_bank;
      urgent_row_s1     <= urgent_row_d;
      rd_urgent_wait_s1 <= rd_urgent_wait_d;
      wr_urgent_wait_s1 <= wr_urgent_wait_d;
    end
  end

endmodule
