// Mode bound of rsd_sched for urgent entries, written from the mode rules.
module rsd_sched_formal_props #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer MODE_BOUND = 32,  // clocks an urgent entry can wait in the other mode, no extension
    parameter integer DWELL_W = 5,
    parameter integer EXTEND_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic [8:0] cfg_t_rcd,
    input logic [8:0] cfg_t_ccdl,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos,
    input logic sc_write_mode,
    input logic [DWELL_W-1:0] mode_dwell_q,
    input logic [EXTEND_W-1:0] extend_count_q
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = 4;
  localparam logic [DWELL_W-1:0] DWELL_FULL = {DWELL_W{1'b1}};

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

  // URGENT ENTRIES WAITING
  // An urgent entry waits while it has an issuable column that is not on the
  // port. The scheduler sees the queue one clock late, and so does this shadow.
  logic rd_waiting_d;
  logic wr_waiting_d;
  logic rd_waiting_q;
  logic wr_waiting_q;

  always_comb begin
    rd_waiting_d = 1'b0;
    wr_waiting_d = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rq_rd_urgent[entry] && |(rq_rd_issue[entry*COLS+:COLS] & ~rd_port[entry*COLS+:COLS])) begin
        rd_waiting_d = 1'b1;
      end
      if (rq_wr_urgent[entry] && |(rq_wr_issue[entry*COLS+:COLS] & ~wr_port[entry*COLS+:COLS])) begin
        wr_waiting_d = 1'b1;
      end
    end
  end

  // EXTENSION LIMIT
  // Past a full dwell the mode may stay for E = h(tRCD + 3 c) + 4 more clocks in
  // which urgent entries of both directions wait, with c = max(tCCDL, 2) slots.
  logic [EXTEND_W-1:0] extend_limit;
  logic [EXTEND_W-1:0] spacing;

  assign spacing = (cfg_t_ccdl < 9'd2) ? EXTEND_W'(2) : EXTEND_W'(cfg_t_ccdl);
  assign extend_limit = (EXTEND_W'(cfg_t_rcd) + 3 * spacing + 1) / 2 + 4;

  // DWELL AND WAIT COUNTS
  // The dwell counts clocks since the mode last changed and stops at its top.
  // The extra count is the number of clocks of the mode, after a full dwell, in
  // which urgent entries of both directions waited, so the dwell alone would have
  // switched. A wait counts the clocks in a row, this one included, in which an
  // urgent entry of one direction waits in the other mode.
  logic mode_q;
  logic [DWELL_W-1:0] dwell_q;  // dwell of the last clock plus one
  logic last_full_q;  // the dwell of the last clock was at its top
  logic rd_waited_q;
  logic wr_waited_q;
  logic [11:0] rd_wait_q;
  logic [11:0] wr_wait_q;
  logic [EXTEND_W-1:0] extra_q;
  logic mode_changed;
  logic [DWELL_W-1:0] dwell;
  logic [EXTEND_W-1:0] extra;
  logic [11:0] rd_wait;
  logic [11:0] wr_wait;

  assign mode_changed = sc_write_mode != mode_q;
  assign dwell = mode_changed ? '0 : dwell_q;
  assign extra = mode_changed ? '0 : extra_q;
  assign rd_wait = (sc_write_mode && rd_waiting_q) ?
      ((rd_wait_q == 12'hfff) ? rd_wait_q : rd_wait_q + 1'b1) : 12'd0;
  assign wr_wait = (!sc_write_mode && wr_waiting_q) ?
      ((wr_wait_q == 12'hfff) ? wr_wait_q : wr_wait_q + 1'b1) : 12'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_waiting_q <= 1'b0;
      wr_waiting_q <= 1'b0;
      mode_q <= 1'b0;
      dwell_q <= '0;
      last_full_q <= 1'b0;
      rd_waited_q <= 1'b0;
      wr_waited_q <= 1'b0;
      rd_wait_q <= '0;
      wr_wait_q <= '0;
      extra_q <= '0;
    end else begin
      rd_waiting_q <= rd_waiting_d;
      wr_waiting_q <= wr_waiting_d;
      mode_q <= sc_write_mode;
      dwell_q <= (dwell == DWELL_FULL) ? dwell : dwell + 1'b1;
      last_full_q <= dwell == DWELL_FULL;
      rd_waited_q <= rd_waiting_q;
      wr_waited_q <= wr_waiting_q;
      rd_wait_q <= rd_wait;
      wr_wait_q <= wr_wait;
      if (dwell == DWELL_FULL && rd_waiting_q && wr_waiting_q && extra != '1) begin
        extra_q <= extra + 1'b1;
      end else begin
        extra_q <= extra;
      end
    end
  end

  // PROPERTIES
  // An urgent read waits in write mode for at most MODE_BOUND + E clocks in a
  // row, and an urgent write in read mode likewise. The extension ends within E
  // clocks of the first clock in which the dwell alone would have switched. A
  // direction with an urgent entry waiting is left only at the end of a full
  // dwell, with an urgent entry of the other direction waiting too.
  logic bad_read_wait;
  logic bad_write_wait;
  logic bad_extension;
  logic bad_leave_read;
  logic bad_leave_write;

  assign bad_read_wait = rd_wait > 12'(MODE_BOUND) + 12'(extend_limit);
  assign bad_write_wait = wr_wait > 12'(MODE_BOUND) + 12'(extend_limit);
  assign bad_extension = extra > extend_limit;
  assign bad_leave_read = mode_changed && sc_write_mode && rd_waited_q && !(last_full_q && wr_waited_q);
  assign bad_leave_write = mode_changed && !sc_write_mode && wr_waited_q &&
      !(last_full_q && rd_waited_q);

  // LEMMAS
  // The dwell and extension counters of the design equal the shadow, and a
  // wait never exceeds the dwell and the extra clocks by more than one clock.
  // Together they rank the wait by the clocks left in the dwell and the
  // extension, so that induction closes at a small depth.
  logic bad_dwell;
  logic bad_extra;
  logic bad_read_rank;
  logic bad_write_rank;

  assign bad_dwell = mode_dwell_q != dwell;
  assign bad_extra = extend_count_q != extra;
  assign bad_read_rank = rd_wait > 12'(dwell) + 12'(extra) + 12'd1;
  assign bad_write_rank = wr_wait > 12'(dwell) + 12'(extra) + 12'd1;

  // ASSERTIONS
  // Yosys takes one clocked immediate form, and the simulation build the
  // concurrent form of the same expressions.
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_read_wait : assert (!bad_read_wait);
      a_write_wait : assert (!bad_write_wait);
      a_extension : assert (!bad_extension);
      a_leave_read : assert (!bad_leave_read);
      a_leave_write : assert (!bad_leave_write);
      l_dwell : assert (!bad_dwell);
      l_extra : assert (!bad_extra);
      l_read_rank : assert (!bad_read_rank);
      l_write_rank : assert (!bad_write_rank);
    end
  end
`else
  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_read_wait);
  a_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_write_wait);
  a_extension :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_extension);
  a_leave_read :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_leave_read);
  a_leave_write :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_leave_write);
  l_dwell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_dwell);
  l_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_extra);
  l_read_rank :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_read_rank);
  l_write_rank :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_write_rank);

  // Waits that reach the other mode, and turns at the end of a full dwell
  c_read_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rd_wait >= 12'd2);
  c_write_wait :
  cover property (@(posedge clk) disable iff (!rst_n) wr_wait >= 12'd2);
  c_extension :
  cover property (@(posedge clk) disable iff (!rst_n) mode_changed && extra_q != '0);
  c_dwell_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      mode_changed && last_full_q && rd_waited_q && wr_waited_q);
`endif

endmodule

`ifndef FORMAL
bind rsd_sched rsd_sched_formal_props #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_rsd_sched_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_t_rcd(cfg_t_rcd),
    .cfg_t_ccdl(cfg_t_ccdl),
    .rq_rd_issue(rq_rd_issue),
    .rq_rd_urgent(rq_rd_urgent),
    .rq_wr_issue(rq_wr_issue),
    .rq_wr_urgent(rq_wr_urgent),
    .sc_col_valid(sc_col_valid),
    .sc_col_write(sc_col_write),
    .sc_col_entry(sc_col_entry),
    .sc_col_pos(sc_col_pos),
    .sc_write_mode(sc_write_mode),
    .mode_dwell_q(mode_dwell_q),
    .extend_count_q(extend_count_q)
);
`endif

`ifndef FORMAL
// PRE wait of an urgent row miss and forced refresh, restated from the sched_pre harness and its variants.
module rsd_sched_pre_props #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer PRE_BOUND = 3,  // clocks to the PRE, as proven
    parameter integer UNFORCED_WAIT = 3,  // clock of a wait from which no unforced refresh goes
    parameter integer SETTLE = 8  // clocks of the proofs' environment needed before a wait
) (
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH-1:0] rq_rd_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH-1:0] rq_wr_hit,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [3:0] rq_hold_pos,
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS-1:0] bk_pre_ok,
    input logic [NUM_BANKS-1:0] bk_refpb_ok,
    input logic bk_prea_ok,
    input logic bk_refab_ok,
    input logic bk_sre_ok,
    input logic bk_srx_ok,
    input logic ref_req_valid,
    input logic [2:0] ref_req_cmd,
    input logic [5:0] ref_req_bank,
    input logic ref_req_forced,
    input logic sc_ref_ack,
    input logic init_stop,
    input logic init_req_valid,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [5:0] sc_row_bank,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos
);

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = 4;
  localparam logic [2:0] CMD_PRE = 3'd1;
  localparam logic [2:0] CMD_PREA = 3'd2;
  localparam logic [2:0] CMD_REFPB = 3'd3;
  localparam logic [2:0] CMD_REFAB = 3'd4;
  localparam logic [2:0] CMD_SRE = 3'd6;
  localparam logic [2:0] CMD_SRX = 3'd7;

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

  // ENTRIES WAITING FOR A PRE
  // An entry waits as the harnesses watch it: urgent with an issuable column off the port, its bank open
  // on another row with the PRE flag set, no older urgent entry of its direction and no urgent entry of
  // the other direction issuable, no other urgent hit to its bank with an issuable column and no older one
  // with a pending column.
  logic [QUEUE_DEPTH-1:0] rd_ready;
  logic [QUEUE_DEPTH-1:0] wr_ready;
  logic [QUEUE_DEPTH-1:0] rd_served;
  logic [QUEUE_DEPTH-1:0] wr_served;
  logic rd_urgent_any;
  logic wr_urgent_any;

  always_comb begin
    rd_urgent_any = 1'b0;
    wr_urgent_any = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rq_rd_urgent[entry] && rq_rd_issue[entry*COLS+:COLS] != 0) rd_urgent_any = 1'b1;
      if (rq_wr_urgent[entry] && rq_wr_issue[entry*COLS+:COLS] != 0) wr_urgent_any = 1'b1;
    end

    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      logic [5:0] rd_bank;
      logic [5:0] wr_bank;
      logic rd_blocked;
      logic wr_blocked;

      rd_bank = rq_rd_bank[entry*6+:6];
      wr_bank = rq_wr_bank[entry*6+:6];
      rd_blocked = wr_urgent_any;
      wr_blocked = rd_urgent_any;
      for (int other = 0; other < QUEUE_DEPTH; other++) begin
        if (other != entry && rq_rd_urgent[other] && rq_rd_issue[other*COLS+:COLS] != 0) begin
          if (!rq_rd_older[other*QUEUE_DEPTH+entry] ||
              (rq_rd_hit[other] && rq_rd_bank[other*6+:6] == rd_bank)) begin
            rd_blocked = 1'b1;
          end
        end
        // an older urgent hit keeps the row while its columns wait for a hazard or a fill
        if (other != entry && rq_rd_urgent[other] && rq_rd_pend[other*COLS+:COLS] != 0 &&
            rq_rd_hit[other] && rq_rd_bank[other*6+:6] == rd_bank &&
            rq_rd_older[entry*QUEUE_DEPTH+other]) begin
          rd_blocked = 1'b1;
        end
        if (other != entry && rq_wr_urgent[other] && rq_wr_issue[other*COLS+:COLS] != 0) begin
          if (!rq_wr_older[other*QUEUE_DEPTH+entry] ||
              (rq_wr_hit[other] && rq_wr_bank[other*6+:6] == wr_bank)) begin
            wr_blocked = 1'b1;
          end
        end
        if (other != entry && rq_wr_urgent[other] && rq_wr_pend[other*COLS+:COLS] != 0 &&
            rq_wr_hit[other] && rq_wr_bank[other*6+:6] == wr_bank &&
            rq_wr_older[entry*QUEUE_DEPTH+other]) begin
          wr_blocked = 1'b1;
        end
      end

      rd_ready[entry] = rq_rd_urgent[entry] && !rq_rd_hit[entry] && rd_bank < NUM_BANKS &&
          (rq_rd_issue[entry*COLS+:COLS] & ~rd_port[entry*COLS+:COLS]) != 0 && !rd_blocked &&
          bk_open[rd_bank] && bk_pre_ok[rd_bank];
      wr_ready[entry] = rq_wr_urgent[entry] && !rq_wr_hit[entry] && wr_bank < NUM_BANKS &&
          (rq_wr_issue[entry*COLS+:COLS] & ~wr_port[entry*COLS+:COLS]) != 0 && !wr_blocked &&
          bk_open[wr_bank] && bk_pre_ok[wr_bank];
      rd_served[entry] = sc_row_valid && sc_row_cmd == CMD_PRE && sc_row_bank == rd_bank;
      wr_served[entry] = sc_row_valid && sc_row_cmd == CMD_PRE && sc_row_bank == wr_bank;
    end
  end

  // WAIT COUNTS
  // The proofs keep initialization, the channel stop and the column position hold off from reset, so a
  // wait is checked only when none of them was seen for SETTLE clocks before it began. The quiet count
  // restarts in every clock with a forced refresh request.
  logic forced_valid;
  logic ref_forced_q;
  logic [7:0] settled_q;
  logic [7:0] settled;
  logic [QUEUE_DEPTH*5-1:0] rd_wait_q;
  logic [QUEUE_DEPTH*5-1:0] wr_wait_q;
  logic [QUEUE_DEPTH*5-1:0] rd_quiet_q;
  logic [QUEUE_DEPTH*5-1:0] wr_quiet_q;
  logic [QUEUE_DEPTH*5-1:0] rd_wait;
  logic [QUEUE_DEPTH*5-1:0] wr_wait;
  logic [QUEUE_DEPTH*5-1:0] rd_quiet;
  logic [QUEUE_DEPTH*5-1:0] wr_quiet;

  function automatic logic [4:0] counted(input logic run, input logic [4:0] count);
    counted = run ? ((count == 5'h1f) ? count : count + 1'b1) : 5'd0;
  endfunction

  assign forced_valid = ref_req_valid && ref_req_forced;
  assign settled = (init_req_valid || init_stop || rq_hold_pos != 0) ? 8'd0 :
      (settled_q == 8'hff) ? settled_q : settled_q + 1'b1;

  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      rd_wait[entry*5+:5] = counted(rd_ready[entry] && !rd_served[entry], rd_wait_q[entry*5+:5]);
      wr_wait[entry*5+:5] = counted(wr_ready[entry] && !wr_served[entry], wr_wait_q[entry*5+:5]);
      rd_quiet[entry*5+:5] = counted(rd_ready[entry] && !rd_served[entry] && !forced_valid,
                                     rd_quiet_q[entry*5+:5]);
      wr_quiet[entry*5+:5] = counted(wr_ready[entry] && !wr_served[entry] && !forced_valid,
                                     wr_quiet_q[entry*5+:5]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_forced_q <= 1'b0;
      settled_q <= '0;
      rd_wait_q <= '0;
      wr_wait_q <= '0;
      rd_quiet_q <= '0;
      wr_quiet_q <= '0;
    end else begin
      ref_forced_q <= ref_req_forced;
      settled_q <= settled;
      rd_wait_q <= rd_wait;
      wr_wait_q <= wr_wait;
      rd_quiet_q <= rd_quiet;
      wr_quiet_q <= wr_quiet;
    end
  end


  // FORCED REFRESH
  // A forced request whose flag is set is on the row slot in the next clock.
  logic forced_legal;
  logic forced_legal_q;
  logic bad_forced;

  always_comb begin
    case (ref_req_cmd)
      CMD_PRE: forced_legal = ref_req_bank < NUM_BANKS && bk_pre_ok[ref_req_bank];
      CMD_REFPB: forced_legal = ref_req_bank < NUM_BANKS && bk_refpb_ok[ref_req_bank];
      CMD_PREA: forced_legal = bk_prea_ok;
      CMD_REFAB: forced_legal = bk_refab_ok;
      CMD_SRE: forced_legal = bk_sre_ok;
      CMD_SRX: forced_legal = bk_srx_ok;
      default: forced_legal = 1'b0;
    endcase
    forced_legal = forced_legal && forced_valid && !sc_ref_ack;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_legal_q <= 1'b0;
    end else begin
      forced_legal_q <= forced_legal;
    end
  end

  assign bad_forced = forced_legal_q && !(sc_ref_ack && sc_row_valid);

  // PROPERTIES
  logic bad_pre_wait;
  logic bad_unforced;
  logic checked_wait;

  always_comb begin
    bad_pre_wait = 1'b0;
    bad_unforced = 1'b0;
    checked_wait = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (9'(settled) >= 9'(rd_wait[entry*5+:5]) + 9'(SETTLE)) begin
        if (rd_quiet[entry*5+:5] > 5'(PRE_BOUND)) bad_pre_wait = 1'b1;
        if (rd_wait[entry*5+:5] >= 5'd2) checked_wait = 1'b1;
        if (rd_wait[entry*5+:5] >= 5'(UNFORCED_WAIT) && sc_ref_ack && !ref_forced_q) bad_unforced = 1'b1;
      end
      if (9'(settled) >= 9'(wr_wait[entry*5+:5]) + 9'(SETTLE)) begin
        if (wr_quiet[entry*5+:5] > 5'(PRE_BOUND)) bad_pre_wait = 1'b1;
        if (wr_wait[entry*5+:5] >= 5'd2) checked_wait = 1'b1;
        if (wr_wait[entry*5+:5] >= 5'(UNFORCED_WAIT) && sc_ref_ack && !ref_forced_q) bad_unforced = 1'b1;
      end
    end
  end

  a_pre_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pre_wait);
  a_pre_unforced :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_unforced);
  a_forced :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_forced);

  // A checked wait that reaches stage 2
  c_pre_wait :
  cover property (@(posedge clk) disable iff (!rst_n) checked_wait);

endmodule

bind rsd_sched rsd_sched_pre_props #(
    .NUM_BANKS  (NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_rsd_sched_pre_props (.*);
`endif
