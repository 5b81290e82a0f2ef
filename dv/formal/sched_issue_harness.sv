// Column issue of a ready urgent entry in rsd_sched, with the other entries free.
module sched_issue_harness #(
    parameter integer NUM_BANKS = 4,
    parameter integer QUEUE_DEPTH = 4,
    parameter integer ROW_W = 1,
    parameter integer ISSUE_BOUND = 4,
    parameter integer WRITE = 0,  // watch a write entry
    parameter integer ROW = 0,  // 1: watch the ACT of a closed bank, 2: the PRE of a row miss
    parameter integer REFRESH = 0,  // refresh requests as rsd_ref makes them, forced or not
    parameter integer UNFORCED_WAIT = 3  // clock of a row command wait from which no unforced refresh goes
) (
    input logic clk,
    input logic rst_n,

    // POLICY
    input logic [1:0] cfg_row_policy,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_high,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_low,
    input logic [8:0] cfg_idle_close,
    input logic [8:0] cfg_t_rcd,
    input logic [8:0] cfg_t_ccdl,

    // QUEUE ENTRIES
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_rd_chunk,
    input logic [QUEUE_DEPTH-1:0] rq_rd_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_wr_chunk,
    input logic [QUEUE_DEPTH-1:0] rq_wr_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [3:0] rq_hold_pos,

    // BANK FLAGS
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS-1:0] bk_idle,
    input logic [NUM_BANKS-1:0] bk_act_ok,
    input logic [NUM_BANKS-1:0] bk_pre_ok,
    input logic [NUM_BANKS-1:0] bk_refpb_ok,
    input logic [2*NUM_BANKS-1:0] bk_rd_ok,
    input logic [2*NUM_BANKS-1:0] bk_wr_ok,
    input logic bk_prea_ok,
    input logic bk_refab_ok,
    input logic bk_mrs_ok,
    input logic bk_sre_ok,
    input logic bk_srx_ok,

    // REFRESH AND INITIALIZATION
    input logic ref_req_valid,
    input logic [2:0] ref_req_cmd,
    input logic [5:0] ref_req_bank,
    input logic ref_req_forced,
    input logic init_stop,
    input logic init_req_valid,
    input logic [2:0] init_req_cmd,
    input logic [3:0] init_req_mr,
    input logic [7:0] init_req_value,

    // ENTRY UNDER WATCH
    input logic [$clog2(QUEUE_DEPTH)-1:0] watch_entry
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer SLOTS = RSD_NUM_SLOTS;

  // RESET
  // Reset is held in the first clock only.
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_q);
  end

  // SCHEDULER
  logic sc_ref_ack;
  logic sc_init_ack;
  logic sc_row_valid;
  logic [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  logic [RSD_BANK_W-1:0] sc_row_bank;
  logic [ROW_W-1:0] sc_row_row;
  logic [RSD_MR_NUM_W-1:0] sc_row_mr;
  logic [RSD_MR_VALUE_W-1:0] sc_row_value;
  logic [SLOTS-1:0] sc_col_valid;
  logic [SLOTS-1:0] sc_col_write;
  logic [SLOTS-1:0] sc_col_ap;
  logic [SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  logic [SLOTS*RSD_COL_W-1:0] sc_col_col;
  logic [SLOTS*ENTRY_W-1:0] sc_col_entry;
  logic [SLOTS*RSD_POS_W-1:0] sc_col_pos;
  logic sc_write_mode;
  logic sc_stat_turnaround;
  logic [SLOTS-1:0] sc_stat_row_hit;

  rsd_sched #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_policy(cfg_row_policy),
      .cfg_wr_high(cfg_wr_high),
      .cfg_wr_low(cfg_wr_low),
      .cfg_idle_close(cfg_idle_close),
      .cfg_t_rcd(cfg_t_rcd),
      .cfg_t_ccdl(cfg_t_ccdl),
      .rq_rd_pend(rq_rd_pend),
      .rq_rd_issue(rq_rd_issue),
      .rq_rd_bank(rq_rd_bank),
      .rq_rd_row(rq_rd_row),
      .rq_rd_chunk(rq_rd_chunk),
      .rq_rd_hit(rq_rd_hit),
      .rq_rd_older(rq_rd_older),
      .rq_rd_urgent(rq_rd_urgent),
      .rq_wr_pend(rq_wr_pend),
      .rq_wr_issue(rq_wr_issue),
      .rq_wr_bank(rq_wr_bank),
      .rq_wr_row(rq_wr_row),
      .rq_wr_chunk(rq_wr_chunk),
      .rq_wr_hit(rq_wr_hit),
      .rq_wr_older(rq_wr_older),
      .rq_wr_urgent(rq_wr_urgent),
      .rq_hold_pos(rq_hold_pos),
      .bk_open(bk_open),
      .bk_idle(bk_idle),
      .bk_act_ok(bk_act_ok),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .ref_req_valid(ref_req_valid),
      .ref_req_cmd(ref_req_cmd),
      .ref_req_bank(ref_req_bank),
      .ref_req_forced(ref_req_forced),
      .sc_ref_ack(sc_ref_ack),
      .init_stop(init_stop),
      .init_req_valid(init_req_valid),
      .init_req_cmd(init_req_cmd),
      .init_req_mr(init_req_mr),
      .init_req_value(init_req_value),
      .sc_init_ack(sc_init_ack),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_row_mr(sc_row_mr),
      .sc_row_value(sc_row_value),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .sc_col_col(sc_col_col),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .sc_write_mode(sc_write_mode),
      .sc_stat_turnaround(sc_stat_turnaround),
      .sc_stat_row_hit(sc_stat_row_hit)
  );

  // WATCHED DIRECTION
  logic [QUEUE_DEPTH*4-1:0] own_pend;
  logic [QUEUE_DEPTH*4-1:0] own_issue;
  logic [QUEUE_DEPTH*6-1:0] own_bank;
  logic [QUEUE_DEPTH*ROW_W-1:0] own_row;
  logic [QUEUE_DEPTH-1:0] own_hit;
  logic [QUEUE_DEPTH-1:0] own_urgent;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] own_older;
  logic [2*NUM_BANKS-1:0] own_ok;
  logic [QUEUE_DEPTH*4-1:0] other_issue;
  logic [QUEUE_DEPTH-1:0] other_urgent;
  logic own_live;
  logic other_live;
  logic own_mode;

  assign own_pend = (WRITE != 0) ? rq_wr_pend : rq_rd_pend;
  assign own_issue = (WRITE != 0) ? rq_wr_issue : rq_rd_issue;
  assign own_bank = (WRITE != 0) ? rq_wr_bank : rq_rd_bank;
  assign own_row = (WRITE != 0) ? rq_wr_row : rq_rd_row;
  assign own_hit = (WRITE != 0) ? rq_wr_hit : rq_rd_hit;
  assign own_urgent = (WRITE != 0) ? rq_wr_urgent : rq_rd_urgent;
  assign own_older = (WRITE != 0) ? rq_wr_older : rq_rd_older;
  assign own_ok = (WRITE != 0) ? bk_wr_ok : bk_rd_ok;
  assign other_issue = (WRITE != 0) ? rq_rd_issue : rq_wr_issue;
  assign other_urgent = (WRITE != 0) ? rq_rd_urgent : rq_wr_urgent;
  assign own_live = (WRITE != 0) ? u_sched.wr_urgent_live : u_sched.rd_urgent_live;
  assign other_live = (WRITE != 0) ? u_sched.rd_urgent_live : u_sched.wr_urgent_live;
  assign own_mode = u_sched.write_mode_q == (WRITE != 0);

  // ENVIRONMENT
  // One entry of the watched direction is chosen freely and held with its bank. While it is urgent, hits
  // its open row and has an issuable column, no older urgent entry of its direction and no urgent entry
  // of the other direction is issuable, its bank stays open with the column flags of both slots set, and
  // no refresh, initialization, channel stop or held position intervenes. As in rsd_rq, its pending
  // columns cover its issuable ones and either age matrix is a strict order. Every other input stays
  // free, so younger urgent entries compete with it.
  logic [ENTRY_W-1:0] watch_q;
  logic [ROW_W-1:0] watch_row_q;
  logic watch_ready_q;
  logic [RSD_BANK_W-1:0] watch_bank_q;
  logic [RSD_BANK_W-1:0] watch_bank;
  logic [3:0] watch_issue;
  logic [3:0] watch_port;
  logic watch_ready;
  logic urgent_ahead;

  always @(posedge clk) begin
    watch_q <= watch_entry;
    watch_row_q <= own_row[watch_entry*ROW_W+:ROW_W];
    watch_ready_q <= watch_ready;
    watch_bank_q <= watch_bank;
  end

  assign watch_bank  = own_bank[watch_entry*6+:6];
  assign watch_issue = own_issue[watch_entry*4+:4];

  always @(*) begin
    watch_port = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (sc_col_valid[slot] && sc_col_write[slot] == (WRITE != 0) &&
          sc_col_entry[slot*ENTRY_W+:ENTRY_W] == watch_entry) begin
        watch_port[sc_col_pos[slot*RSD_POS_W+:RSD_POS_W]] = 1'b1;
      end
    end
    urgent_ahead = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (entry != watch_entry && own_urgent[entry] && own_issue[entry*4+:4] != 0 &&
          !own_older[entry*QUEUE_DEPTH+watch_entry]) begin
        urgent_ahead = 1'b1;
      end
      if (other_urgent[entry] && other_issue[entry*4+:4] != 0) begin
        urgent_ahead = 1'b1;
      end
    end
  end

  // With ROW at 1 the entry is ready while its bank is closed, and an ACT to its bank and row serves it.
  // With ROW at 2 it is ready while its bank is open and it misses the row, and a PRE of the bank
  // serves it.
  logic watch_served;

  always @(*) begin
    case (ROW)
      1: begin
        watch_served = sc_row_valid && sc_row_cmd == RSD_CMD_ACT && sc_row_bank == watch_bank &&
            sc_row_row == own_row[watch_entry*ROW_W+:ROW_W];
        watch_ready = own_urgent[watch_entry] && !bk_open[watch_bank];
      end
      2: begin
        watch_served = sc_row_valid && sc_row_cmd == RSD_CMD_PRE && sc_row_bank == watch_bank;
        watch_ready = own_urgent[watch_entry] && bk_open[watch_bank] && !own_hit[watch_entry];
      end
      default: begin
        watch_served = watch_port != 0;
        watch_ready = own_urgent[watch_entry] && own_hit[watch_entry];
      end
    endcase
    watch_ready = watch_ready && (watch_issue & ~watch_port) != 0;
  end

  // An urgent hit to the open row goes before the PRE, as the specification's urgency rules say, and
  // so does an older one whose columns wait for a hazard or a fill. With ROW at 2 no other urgent entry
  // of the watched direction hits the bank in either way while it waits. A younger urgent hit whose
  // columns all wait stays free, and its row must not hold the PRE back.
  logic urgent_hit;

  always @(*) begin
    urgent_hit = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (entry != watch_entry && own_urgent[entry] && own_hit[entry] &&
          own_issue[entry*4+:4] != 0 && own_bank[entry*6+:6] == watch_bank) begin
        urgent_hit = 1'b1;
      end
      if (entry != watch_entry && own_urgent[entry] && own_hit[entry] &&
          own_pend[entry*4+:4] != 0 && own_bank[entry*6+:6] == watch_bank &&
          own_older[watch_entry*QUEUE_DEPTH+entry]) begin
        urgent_hit = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (!first_q) assume (watch_entry == watch_q && watch_bank == watch_bank_q);
      assume ((watch_issue & ~own_pend[watch_entry*4+:4]) == 0);
      assume (!init_req_valid && !init_stop && rq_hold_pos == 0);
      // rsd_ref asks for a PRE only when forced, and for every all-bank command only when forced.
      if (REFRESH == 0) begin
        assume (!ref_req_valid);
      end else if (ref_req_valid) begin
        assume (ref_req_forced || ref_req_cmd == RSD_CMD_REFPB);
        assume (ref_req_bank < NUM_BANKS);
      end
      // rsd_bank sets the ACT, REFpb and idle flags of closed banks only, and the PRE and column
      // flags of open banks only.
      assume ((bk_idle & bk_open) == 0 && (bk_act_ok & ~bk_idle) == 0 && (bk_pre_ok & ~bk_open) == 0);
      assume ((bk_refpb_ok & ~bk_idle) == 0);
      assume (((bk_rd_ok | bk_wr_ok) & ~{bk_open, bk_open}) == 0);
      for (int row = 0; row < QUEUE_DEPTH; row++) begin
        for (int col = 0; col < QUEUE_DEPTH; col++) begin
          if (row != col) begin
            assume (rq_rd_older[row*QUEUE_DEPTH+col] != rq_rd_older[col*QUEUE_DEPTH+row]);
            assume (rq_wr_older[row*QUEUE_DEPTH+col] != rq_wr_older[col*QUEUE_DEPTH+row]);
            for (int third = 0; third < QUEUE_DEPTH; third++) begin
              if (rq_rd_older[row*QUEUE_DEPTH+col] && rq_rd_older[col*QUEUE_DEPTH+third]) begin
                assume (third == row || rq_rd_older[row*QUEUE_DEPTH+third]);
              end
              if (rq_wr_older[row*QUEUE_DEPTH+col] && rq_wr_older[col*QUEUE_DEPTH+third]) begin
                assume (third == row || rq_wr_older[row*QUEUE_DEPTH+third]);
              end
            end
          end
        end
      end
      if (watch_ready) begin
        assume (!urgent_ahead);
        assume (watch_bank < NUM_BANKS);
        if (ROW == 1) begin
          assume (bk_act_ok[watch_bank] && bk_idle[watch_bank]);
          if (watch_ready_q) assume (own_row[watch_entry*ROW_W+:ROW_W] == watch_row_q);
        end else if (ROW == 2) begin
          assume (bk_pre_ok[watch_bank] && !urgent_hit);
        end else begin
          assume (bk_open[watch_bank] && own_ok[watch_bank] && own_ok[NUM_BANKS+watch_bank]);
        end
      end
    end
  end

  // ISSUE BOUND
  // The wait counts the clocks in a row, this one included, in which the entry is ready and none of
  // its columns is on the port.
  logic [4:0] wait_q;
  logic [4:0] wait_count;

  assign wait_count = (watch_ready && !watch_served) ?
      ((wait_q == 5'h1f) ? wait_q : wait_q + 1'b1) : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_count;
    end
  end

  logic [5:0] limit;

  assign limit = 6'(ISSUE_BOUND);

  // REFRESH INTERFERENCE
  // With REFRESH set the wait is also counted from the last clock with a forced request, and that
  // count is bounded instead, because a forced request goes ahead of every entry for as long as it
  // waits for its own flag. An unforced refresh goes out only in the first clocks of a row command
  // wait, before stage 1 has seen the urgent entry.
  logic forced_valid;
  logic ref_forced_q;
  logic unforced_on_port;
  logic [4:0] quiet_q;
  logic [4:0] quiet_count;

  assign forced_valid = ref_req_valid && ref_req_forced;


  // A forced request whose flag is set is on the row slot in the next clock, so the time it is pending
  // is the time its flag takes, which bank_ready bounds.
  logic forced_legal;
  logic forced_legal_q;

  always @(*) begin
    case (ref_req_cmd)
      RSD_CMD_PRE: forced_legal = bk_pre_ok[ref_req_bank];
      RSD_CMD_REFPB: forced_legal = bk_refpb_ok[ref_req_bank];
      RSD_CMD_PREA: forced_legal = bk_prea_ok;
      RSD_CMD_REFAB: forced_legal = bk_refab_ok;
      RSD_CMD_SRE: forced_legal = bk_sre_ok;
      RSD_CMD_SRX: forced_legal = bk_srx_ok;
      default: forced_legal = 1'b0;
    endcase
    forced_legal = forced_legal && forced_valid && !sc_ref_ack;
  end
  assign unforced_on_port = sc_ref_ack && !ref_forced_q;
  assign quiet_count = (watch_ready && !watch_served && !forced_valid) ?
      ((quiet_q == 5'h1f) ? quiet_q : quiet_q + 1'b1) : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_forced_q <= 1'b0;
      forced_legal_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      ref_forced_q <= ref_req_forced;
      forced_legal_q <= forced_legal;
      quiet_q <= quiet_count;
    end
  end

  always @(posedge clk) begin
    if (rst_n && REFRESH != 0) begin
      a_refresh_issue : assert (6'(quiet_count) <= limit);
      l_quiet : assert (quiet_count <= wait_count);
      a_forced : assert (!forced_legal_q || (sc_ref_ack && sc_row_valid));
      if (ROW != 0 && wait_count >= 5'(UNFORCED_WAIT)) begin
        a_unforced : assert (!unforced_on_port);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && REFRESH == 0) begin
      a_issue : assert (6'(wait_count) <= limit);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (wait_count >= 5'd2) begin
        l_live : assert (own_live && !other_live);
      end
      if (wait_count >= 5'd3) begin
        l_mode : assert (own_mode);
      end
    end
  end

  // REACH
  // The cover job shows a PRE wait in which a younger urgent hit of the watched direction keeps a column
  // pending on the bank with none issuable, as an RMW read does while it waits for an older write, for
  // every clock from stage 1 to the PRE on the port.
`ifdef COVER
  logic younger_wait;
  logic [2:0] younger_run_q;

  always @(*) begin
    younger_wait = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (entry != watch_entry && own_urgent[entry] && own_hit[entry] &&
          own_bank[entry*6+:6] == watch_bank && own_older[entry*QUEUE_DEPTH+watch_entry] &&
          own_pend[entry*4+:4] != 0 && own_issue[entry*4+:4] == 0) begin
        younger_wait = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      younger_run_q <= '0;
    end else if (watch_ready && younger_wait && !watch_served) begin
      younger_run_q <= (younger_run_q == 3'd7) ? younger_run_q : younger_run_q + 1'b1;
    end else begin
      younger_run_q <= '0;
    end
  end

  always @(*) begin
    if (rst_n && ROW == 2) begin
      c_pre_younger : cover (watch_ready && younger_wait && watch_served && younger_run_q >= 3'd3);
    end
  end
`endif

  // URGENT ORDER
  // The order properties hold in every clock, with the age matrices strict orders as assumed above.
  rsd_sched_order_props #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_order (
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

endmodule
