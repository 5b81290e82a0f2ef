// Service order of urgent entries in rsd_sched, written from the scheduling rules.
module rsd_sched_order_props #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH-1:0] rq_rd_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row,
    input logic [QUEUE_DEPTH-1:0] rq_wr_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [3:0] rq_hold_pos,
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS-1:0] bk_idle,
    input logic [NUM_BANKS-1:0] bk_act_ok,
    input logic [2*NUM_BANKS-1:0] bk_rd_ok,
    input logic [2*NUM_BANKS-1:0] bk_wr_ok,
    input logic ref_req_valid,
    input logic ref_req_forced,
    input logic init_stop,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [5:0] sc_row_bank,
    input logic [ROW_W-1:0] sc_row_row,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos,
    input logic sc_write_mode
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = 4;
  localparam logic [2:0] CMD_ACT = 3'd0;

  // COLUMNS ON THE PORT
  logic [QUEUE_DEPTH*COLS-1:0] rd_port;
  logic [QUEUE_DEPTH*COLS-1:0] wr_port;

  always_comb begin
    rd_port = '0;
    wr_port = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (sc_col_valid[slot]) begin
        if (sc_col_write[slot]) begin
          wr_port[{sc_col_entry[slot*ENTRY_W+:ENTRY_W], sc_col_pos[slot*2+:2]}] = 1'b1;
        end else begin
          rd_port[{sc_col_entry[slot*ENTRY_W+:ENTRY_W], sc_col_pos[slot*2+:2]}] = 1'b1;
        end
      end
    end
  end

  // OLDEST URGENT ENTRIES
  // Among urgent entries of one direction the older goes first. For the row slot the oldest is taken
  // over the urgent entries with a column that may issue, and for the column slots over those that also
  // hit their row with a column not on the port and that no older urgent entry of their direction,
  // missing the row open in their bank, holds off.
  logic [QUEUE_DEPTH-1:0] rd_row_set;
  logic [QUEUE_DEPTH-1:0] wr_row_set;
  logic [QUEUE_DEPTH-1:0] rd_col_set;
  logic [QUEUE_DEPTH-1:0] wr_col_set;
  logic [QUEUE_DEPTH-1:0] rd_row_first;
  logic [QUEUE_DEPTH-1:0] wr_row_first;
  logic [QUEUE_DEPTH-1:0] rd_col_first;
  logic [QUEUE_DEPTH-1:0] wr_col_first;
  logic rd_urgent_any;
  logic wr_urgent_any;
  logic rd_urgent_wait;  // an urgent read has an issuable column off the port, as the mode sees it
  logic wr_urgent_wait;

  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      rd_row_set[entry] = rq_rd_urgent[entry] && rq_rd_issue[entry*COLS+:COLS] != 0;
      wr_row_set[entry] = rq_wr_urgent[entry] && rq_wr_issue[entry*COLS+:COLS] != 0;
      rd_col_set[entry] = rq_rd_urgent[entry] && rq_rd_hit[entry] &&
          (rq_rd_issue[entry*COLS+:COLS] & ~rd_port[entry*COLS+:COLS]) != 0;
      wr_col_set[entry] = rq_wr_urgent[entry] && rq_wr_hit[entry] &&
          (rq_wr_issue[entry*COLS+:COLS] & ~wr_port[entry*COLS+:COLS]) != 0;
    end
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      for (int other = 0; other < QUEUE_DEPTH; other++) begin
        if (other != entry && rq_rd_older[entry*QUEUE_DEPTH+other] && rd_row_set[other] &&
            !rq_rd_hit[other] && rq_rd_bank[other*6+:6] == rq_rd_bank[entry*6+:6] &&
            rq_rd_bank[entry*6+:6] < NUM_BANKS && bk_open[rq_rd_bank[entry*6+:6]]) begin
          rd_col_set[entry] = 1'b0;
        end
        if (other != entry && rq_wr_older[entry*QUEUE_DEPTH+other] && wr_row_set[other] &&
            !rq_wr_hit[other] && rq_wr_bank[other*6+:6] == rq_wr_bank[entry*6+:6] &&
            rq_wr_bank[entry*6+:6] < NUM_BANKS && bk_open[rq_wr_bank[entry*6+:6]]) begin
          wr_col_set[entry] = 1'b0;
        end
      end
    end
    rd_urgent_any = rd_row_set != 0;
    wr_urgent_any = wr_row_set != 0;
    rd_urgent_wait = 1'b0;
    wr_urgent_wait = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rq_rd_urgent[entry] && (rq_rd_issue[entry*COLS+:COLS] & ~rd_port[entry*COLS+:COLS]) != 0)
        rd_urgent_wait = 1'b1;
      if (rq_wr_urgent[entry] && (rq_wr_issue[entry*COLS+:COLS] & ~wr_port[entry*COLS+:COLS]) != 0)
        wr_urgent_wait = 1'b1;
    end
    rd_row_first = rd_row_set;
    wr_row_first = wr_row_set;
    rd_col_first = rd_col_set;
    wr_col_first = wr_col_set;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      for (int other = 0; other < QUEUE_DEPTH; other++) begin
        if (other != entry && rq_rd_older[entry*QUEUE_DEPTH+other]) begin
          if (rd_row_set[other]) rd_row_first[entry] = 1'b0;
          if (rd_col_set[other]) rd_col_first[entry] = 1'b0;
        end
        if (other != entry && rq_wr_older[entry*QUEUE_DEPTH+other]) begin
          if (wr_row_set[other]) wr_row_first[entry] = 1'b0;
          if (wr_col_set[other]) wr_col_first[entry] = 1'b0;
        end
      end
    end
  end

  // URGENT ACT AND COLUMN DUE
  // The ACT is due when the oldest urgent entry's bank is closed and ready for it, and the column when
  // the oldest urgent row hit has columns that are not on the port. When both directions have one, the
  // current mode's is followed.
  logic rd_act_due;
  logic wr_act_due;
  logic [5:0] rd_act_bank;
  logic [5:0] wr_act_bank;
  logic [ROW_W-1:0] rd_act_row;
  logic [ROW_W-1:0] wr_act_row;
  logic rd_col_due;
  logic wr_col_due;
  logic [ENTRY_W-1:0] rd_col_entry;
  logic [ENTRY_W-1:0] wr_col_entry;
  logic [5:0] rd_col_bank;
  logic [5:0] wr_col_bank;
  logic [COLS-1:0] rd_col_live;
  logic [COLS-1:0] wr_col_live;

  always_comb begin
    rd_act_due = 1'b0;
    wr_act_due = 1'b0;
    rd_act_bank = '0;
    wr_act_bank = '0;
    rd_act_row = '0;
    wr_act_row = '0;
    rd_col_due = 1'b0;
    wr_col_due = 1'b0;
    rd_col_entry = '0;
    wr_col_entry = '0;
    rd_col_bank = '0;
    wr_col_bank = '0;
    rd_col_live = '0;
    wr_col_live = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rd_row_first[entry] && rq_rd_bank[entry*6+:6] < NUM_BANKS &&
          bk_idle[rq_rd_bank[entry*6+:6]]) begin
        rd_act_due  = 1'b1;
        rd_act_bank = rq_rd_bank[entry*6+:6];
        rd_act_row  = rq_rd_row[entry*ROW_W+:ROW_W];
      end
      if (wr_row_first[entry] && rq_wr_bank[entry*6+:6] < NUM_BANKS &&
          bk_idle[rq_wr_bank[entry*6+:6]]) begin
        wr_act_due  = 1'b1;
        wr_act_bank = rq_wr_bank[entry*6+:6];
        wr_act_row  = rq_wr_row[entry*ROW_W+:ROW_W];
      end
      if (rd_col_first[entry]) begin
        rd_col_due = 1'b1;
        rd_col_entry = ENTRY_W'(entry);
        rd_col_bank = rq_rd_bank[entry*6+:6];
        rd_col_live = rq_rd_issue[entry*COLS+:COLS] & ~rd_port[entry*COLS+:COLS];
      end
      if (wr_col_first[entry]) begin
        wr_col_due = 1'b1;
        wr_col_entry = ENTRY_W'(entry);
        wr_col_bank = rq_wr_bank[entry*6+:6];
        wr_col_live = rq_wr_issue[entry*COLS+:COLS] & ~wr_port[entry*COLS+:COLS];
      end
    end
  end

  logic act_due;
  logic act_write;
  logic [5:0] act_bank;
  logic [ROW_W-1:0] act_row;
  logic col_due;
  logic col_write;
  logic [ENTRY_W-1:0] col_entry;
  logic [5:0] col_bank;
  logic [COLS-1:0] col_live;

  assign act_write = wr_act_due && (!rd_act_due || sc_write_mode);
  assign act_due = rd_act_due || wr_act_due;
  assign act_bank = act_write ? wr_act_bank : rd_act_bank;
  assign act_row = act_write ? wr_act_row : rd_act_row;
  assign col_write = wr_col_due && (!rd_col_due || sc_write_mode);
  assign col_due = rd_col_due || wr_col_due;
  assign col_entry = col_write ? wr_col_entry : rd_col_entry;
  assign col_bank = col_write ? wr_col_bank : rd_col_bank;
  assign col_live = col_write ? wr_col_live : rd_col_live;

  // PIPELINE OF THE SCHEDULER
  // The row command goes out three clocks after the queue state. The mode of the next clock decides
  // between the directions, as the row rules say, unless the other direction has no urgent entry. The
  // third clock brings the bank flags of the row slot and of column slot 0, and the columns that went
  // to the port in the meantime are no longer due. An urgent ACT is not due in a clock of the other
  // direction's mode when the queue state that set that mode, the one after the ACT's own, had an
  // urgent entry of the other direction waiting.
  logic act_due_q1;
  logic act_write_q1;
  logic act_other_q1;  // the other direction had an urgent entry
  logic [5:0] act_bank_q1;
  logic [ROW_W-1:0] act_row_q1;
  logic act_due_q2;
  logic act_write_q2;
  logic act_stop_q2;  // the other direction had an urgent entry waiting in the next queue state
  logic [5:0] act_bank_q2;
  logic [ROW_W-1:0] act_row_q2;
  logic act_due_q3;
  logic act_write_q3;
  logic act_stop_q3;
  logic [5:0] act_bank_q3;
  logic [ROW_W-1:0] act_row_q3;
  logic col_due_q1;
  logic col_write_q1;
  logic [ENTRY_W-1:0] col_entry_q1;
  logic [5:0] col_bank_q1;
  logic [COLS-1:0] col_live_q1;
  logic col_due_q2;
  logic col_write_q2;
  logic [ENTRY_W-1:0] col_entry_q2;
  logic [5:0] col_bank_q2;
  logic [COLS-1:0] col_live_q2;
  logic col_due_q3;
  logic col_write_q3;
  logic [ENTRY_W-1:0] col_entry_q3;
  logic [COLS-1:0] col_live_q3;
  logic act_mode_ok;
  logic col_mode_ok;
  logic [COLS-1:0] col_live_next;
  logic [COLS-1:0] col_live_last;
  logic act_slot_ok;
  logic col_slot_ok;

  always_comb begin
    act_mode_ok = !act_other_q1 || (sc_write_mode == act_write_q1);
    col_mode_ok = sc_write_mode == col_write_q1;
    col_live_next = col_live_q1 & ~(col_write_q1 ? wr_port[col_entry_q1*COLS+:COLS] :
        rd_port[col_entry_q1*COLS+:COLS]);
    col_live_last = col_live_q2 & ~(col_write_q2 ? wr_port[col_entry_q2*COLS+:COLS] :
        rd_port[col_entry_q2*COLS+:COLS]) & ~rq_hold_pos;
    act_slot_ok = act_bank_q2 < NUM_BANKS && bk_act_ok[act_bank_q2] && !bk_open[act_bank_q2] &&
        !init_stop && !(ref_req_valid && ref_req_forced);
    col_slot_ok = col_bank_q2 < NUM_BANKS && col_live_last != 0 &&
        (col_write_q2 ? bk_wr_ok[col_bank_q2] : bk_rd_ok[col_bank_q2]) && !init_stop &&
        !(ref_req_valid && ref_req_forced);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_due_q1 <= 1'b0;
      act_write_q1 <= 1'b0;
      act_other_q1 <= 1'b0;
      act_bank_q1 <= '0;
      act_row_q1 <= '0;
      act_due_q2 <= 1'b0;
      act_write_q2 <= 1'b0;
      act_stop_q2 <= 1'b0;
      act_bank_q2 <= '0;
      act_row_q2 <= '0;
      act_due_q3 <= 1'b0;
      act_write_q3 <= 1'b0;
      act_stop_q3 <= 1'b0;
      act_bank_q3 <= '0;
      act_row_q3 <= '0;
      col_due_q1 <= 1'b0;
      col_write_q1 <= 1'b0;
      col_entry_q1 <= '0;
      col_bank_q1 <= '0;
      col_live_q1 <= '0;
      col_due_q2 <= 1'b0;
      col_write_q2 <= 1'b0;
      col_entry_q2 <= '0;
      col_bank_q2 <= '0;
      col_live_q2 <= '0;
      col_due_q3 <= 1'b0;
      col_write_q3 <= 1'b0;
      col_entry_q3 <= '0;
      col_live_q3 <= '0;
    end else begin
      act_due_q1 <= act_due;
      act_write_q1 <= act_write;
      act_other_q1 <= act_write ? rd_urgent_any : wr_urgent_any;
      act_bank_q1 <= act_bank;
      act_row_q1 <= act_row;
      act_due_q2 <= act_due_q1 && act_mode_ok;
      act_write_q2 <= act_write_q1;
      act_stop_q2 <= act_write_q1 ? rd_urgent_wait : wr_urgent_wait;
      act_bank_q2 <= act_bank_q1;
      act_row_q2 <= act_row_q1;
      act_due_q3 <= act_due_q2 && act_slot_ok;
      act_write_q3 <= act_write_q2;
      act_stop_q3 <= act_stop_q2;
      act_bank_q3 <= act_bank_q2;
      act_row_q3 <= act_row_q2;
      col_due_q1 <= col_due;
      col_write_q1 <= col_write;
      col_entry_q1 <= col_entry;
      col_bank_q1 <= col_bank;
      col_live_q1 <= col_live;
      col_due_q2 <= col_due_q1 && col_mode_ok && col_live_next != 0;
      col_write_q2 <= col_write_q1;
      col_entry_q2 <= col_entry_q1;
      col_bank_q2 <= col_bank_q1;
      col_live_q2 <= col_live_next;
      col_due_q3 <= col_due_q2 && col_slot_ok;
      col_write_q3 <= col_write_q2;
      col_entry_q3 <= col_entry_q2;
      col_live_q3 <= col_live_last;
    end
  end

  // PROPERTIES
  // The oldest urgent entry that needs an ACT has it on the row slot three clocks after the queue
  // state, ahead of every other row command but a forced refresh, when its bank stays ready for it.
  // The oldest urgent row hit of the current mode has one of its columns on column slot 0 three clocks
  // after the queue state when slot 0 may serve its bank, whatever the urgent entries of other bank
  // groups.
  logic bad_urgent_act;
  logic bad_urgent_column;

  assign bad_urgent_act = act_due_q3 && !(act_stop_q3 && sc_write_mode != act_write_q3) &&
      !(sc_row_valid && sc_row_cmd == CMD_ACT &&
      sc_row_bank == act_bank_q3 && sc_row_row == act_row_q3);
  assign bad_urgent_column = col_due_q3 && !(sc_col_valid[0] && sc_col_write[0] == col_write_q3 &&
      sc_col_entry[ENTRY_W-1:0] == col_entry_q3 && col_live_q3[sc_col_pos[1:0]]);

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_urgent_act : assert (!bad_urgent_act);
      a_urgent_column : assert (!bad_urgent_column);
    end
  end
`else
  a_urgent_act :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_urgent_act);
  a_urgent_column :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_urgent_column);

  // Both properties reached in simulation
  c_urgent_act :
  cover property (@(posedge clk) disable iff (!rst_n) act_due_q3);
  c_urgent_column :
  cover property (@(posedge clk) disable iff (!rst_n) col_due_q3);
`endif

endmodule

`ifndef FORMAL
bind rsd_sched rsd_sched_order_props #(
    .NUM_BANKS(NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROW_W(ROW_W)
) u_rsd_sched_order_props (
    .clk(clk),
    .rst_n(rst_n),
    .rq_rd_issue(rq_rd_issue),
    .rq_rd_bank(rq_rd_bank),
    .rq_rd_row(rq_rd_row),
    .rq_rd_hit(rq_rd_hit),
    .rq_rd_older(rq_rd_older),
    .rq_rd_urgent(rq_rd_urgent),
    .rq_wr_issue(rq_wr_issue),
    .rq_wr_bank(rq_wr_bank),
    .rq_wr_row(rq_wr_row),
    .rq_wr_hit(rq_wr_hit),
    .rq_wr_older(rq_wr_older),
    .rq_wr_urgent(rq_wr_urgent),
    .rq_hold_pos(rq_hold_pos),
    .bk_open(bk_open),
    .bk_idle(bk_idle),
    .bk_act_ok(bk_act_ok),
    .bk_rd_ok(bk_rd_ok),
    .bk_wr_ok(bk_wr_ok),
    .ref_req_valid(ref_req_valid),
    .ref_req_forced(ref_req_forced),
    .init_stop(init_stop),
    .sc_row_valid(sc_row_valid),
    .sc_row_cmd(sc_row_cmd),
    .sc_row_bank(sc_row_bank),
    .sc_row_row(sc_row_row),
    .sc_col_valid(sc_col_valid),
    .sc_col_write(sc_col_write),
    .sc_col_entry(sc_col_entry),
    .sc_col_pos(sc_col_pos),
    .sc_write_mode(sc_write_mode)
);
`endif
