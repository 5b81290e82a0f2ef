module rsd_sched_checker #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] cfg_row_policy,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_high,
    input logic [$clog2(QUEUE_DEPTH):0] cfg_wr_low,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_rd_chunk,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_wr_chunk,
    input logic [3:0] rq_hold_pos,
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
    input logic sc_ref_ack,
    input logic init_stop,
    input logic sc_init_ack,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [5:0] sc_row_bank,
    input logic [ROW_W-1:0] sc_row_row,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [1:0] sc_col_ap,
    input logic [11:0] sc_col_bank,
    input logic [9:0] sc_col_col,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos,
    input logic sc_write_mode,
    input logic rd_live,
    input logic wr_live,
    input logic [QUEUE_DEPTH-1:0] wr_alive_s1,
    input logic rd_urgent_live,
    input logic wr_urgent_live,
    input logic urgent_pulls_read,
    input logic urgent_pulls_write
);

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int HISTORY = 3;

  localparam logic [2:0] CMD_ACT = 3'd0;
  localparam logic [2:0] CMD_PRE = 3'd1;
  localparam logic [2:0] CMD_PREA = 3'd2;
  localparam logic [2:0] CMD_REFPB = 3'd3;
  localparam logic [2:0] CMD_REFAB = 3'd4;
  localparam logic [2:0] CMD_MRS = 3'd5;
  localparam logic [2:0] CMD_SRE = 3'd6;

  // FLAGS OF THE PREVIOUS CLOCK
  logic [NUM_BANKS-1:0] act_ok_q;
  logic [NUM_BANKS-1:0] pre_ok_q;
  logic [NUM_BANKS-1:0] refpb_ok_q;
  logic [2*NUM_BANKS-1:0] rd_ok_q;
  logic [2*NUM_BANKS-1:0] wr_ok_q;
  logic [4:0] chan_ok_q;
  logic init_stop_q;
  logic [3:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_q <= '0;
      pre_ok_q <= '0;
      refpb_ok_q <= '0;
      rd_ok_q <= '0;
      wr_ok_q <= '0;
      chan_ok_q <= '0;
      init_stop_q <= 1'b0;
      hold_q <= '0;
    end else begin
      act_ok_q <= bk_act_ok;
      pre_ok_q <= bk_pre_ok;
      refpb_ok_q <= bk_refpb_ok;
      rd_ok_q <= bk_rd_ok;
      wr_ok_q <= bk_wr_ok;
      chan_ok_q <= {bk_srx_ok, bk_sre_ok, bk_mrs_ok, bk_refab_ok, bk_prea_ok};
      init_stop_q <= init_stop;
      hold_q <= rq_hold_pos;
    end
  end

  // GRANT HISTORY
  logic [HISTORY*2-1:0] hist_valid;
  logic [HISTORY*2-1:0] hist_write;
  logic [HISTORY*2*ENTRY_W-1:0] hist_entry;
  logic [HISTORY*2*2-1:0] hist_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
      hist_write <= '0;
      hist_entry <= '0;
      hist_pos   <= '0;
    end else begin
      hist_valid <= {hist_valid[(HISTORY-1)*2-1:0], sc_col_valid};
      hist_write <= {hist_write[(HISTORY-1)*2-1:0], sc_col_write};
      hist_entry <= {hist_entry[(HISTORY-1)*2*ENTRY_W-1:0], sc_col_entry};
      hist_pos   <= {hist_pos[(HISTORY-1)*2*2-1:0], sc_col_pos};
    end
  end

  function automatic logic repeated(int slot);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < HISTORY * 2; k++) begin
      if (hist_valid[k] && hist_write[k] == sc_col_write[slot] &&
          hist_entry[k*ENTRY_W+:ENTRY_W] == sc_col_entry[slot*ENTRY_W+:ENTRY_W] &&
          hist_pos[k*2+:2] == sc_col_pos[slot*2+:2])
        hit = 1'b1;
    end
    if (slot == 1 && sc_col_valid[0] && sc_col_write[0] == sc_col_write[1] &&
        sc_col_entry[ENTRY_W-1:0] == sc_col_entry[2*ENTRY_W-1:ENTRY_W] &&
        sc_col_pos[1:0] == sc_col_pos[3:2])
      hit = 1'b1;
    return hit;
  endfunction

  // OPEN ROWS SEEN ON THE PORT
  logic [NUM_BANKS-1:0] shadow_open;
  logic [ROW_W-1:0] shadow_row[NUM_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_open <= '0;
      for (int b = 0; b < NUM_BANKS; b++) shadow_row[b] <= '0;
    end else begin
      if (sc_row_valid && sc_row_cmd == CMD_ACT) begin
        shadow_open[sc_row_bank] <= 1'b1;
        shadow_row[sc_row_bank]  <= sc_row_row;
      end
      if (sc_row_valid && sc_row_cmd == CMD_PRE) shadow_open[sc_row_bank] <= 1'b0;
      if (sc_row_valid && sc_row_cmd == CMD_PREA) shadow_open <= '0;
      for (int s = 0; s < 2; s++) begin
        if (sc_col_valid[s] && sc_col_ap[s]) shadow_open[sc_col_bank[s*6+:6]] <= 1'b0;
      end
    end
  end

  function automatic logic row_matches(int slot);
    int entry;
    int bank;
    entry = sc_col_entry[slot*ENTRY_W+:ENTRY_W];
    bank  = sc_col_bank[slot*6+:6];
    if (bank >= NUM_BANKS || !shadow_open[bank]) return 1'b0;
    if (sc_col_write[slot])
      return rq_wr_row[entry*ROW_W+:ROW_W] == shadow_row[bank] &&
          rq_wr_bank[entry*6+:6] == bank[5:0] &&
          rq_wr_chunk[entry*3+:3] == sc_col_col[slot*5+2+:3];
    return rq_rd_row[entry*ROW_W+:ROW_W] == shadow_row[bank] &&
        rq_rd_bank[entry*6+:6] == bank[5:0] && rq_rd_chunk[entry*3+:3] == sc_col_col[slot*5+2+:3];
  endfunction

  function automatic logic column_flag(int slot);
    int bank;
    bank = sc_col_bank[slot*6+:6];
    if (bank >= NUM_BANKS) return 1'b0;
    return sc_col_write[slot] ? wr_ok_q[slot*NUM_BANKS+bank] : rd_ok_q[slot*NUM_BANKS+bank];
  endfunction

  function automatic logic row_flag();
    int bank;
    bank = sc_row_bank;
    case (sc_row_cmd)
      CMD_ACT:   return bank < NUM_BANKS && act_ok_q[bank];
      CMD_PRE:   return bank < NUM_BANKS && pre_ok_q[bank];
      CMD_REFPB: return bank < NUM_BANKS && refpb_ok_q[bank];
      CMD_PREA:  return chan_ok_q[0];
      CMD_REFAB: return chan_ok_q[1];
      CMD_MRS:   return chan_ok_q[2];
      CMD_SRE:   return chan_ok_q[3];
      default:   return chan_ok_q[4];
    endcase
  endfunction

  // WATERMARK COUNT AS STAGE 1 SEES IT
  function automatic int issuable_writes(logic [QUEUE_DEPTH*4-1:0] issue);
    int count;
    count = 0;
    for (int e = 0; e < QUEUE_DEPTH; e++) count += (issue[e*4+:4] != 0);
    return count;
  endfunction

  // Stage 1 leaves out the write columns on the port.
  logic [QUEUE_DEPTH*4-1:0] wr_port;
  always_comb begin
    wr_port = '0;
    for (int s = 0; s < 2; s++)
      if (sc_col_valid[s] && sc_col_write[s]) wr_port[sc_col_entry[s*ENTRY_W+:ENTRY_W]*4+sc_col_pos[s*2+:2]] = 1'b1;
  end

  logic [QUEUE_DEPTH*4-1:0] wr_issue_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_issue_q <= '0;
    else wr_issue_q <= rq_wr_issue & ~wr_port;
  end

  int write_count;
  assign write_count = issuable_writes(wr_issue_q);

  // WRITE BATCH
  // The live writes of the last read-mode clock, less those that stopped being live since.
  logic [QUEUE_DEPTH-1:0] batch;
  logic batch_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) batch <= '0;
    else if (!sc_write_mode) batch <= wr_alive_s1;
    else batch <= batch & wr_alive_s1;
  end

  assign batch_live = sc_write_mode && (batch & wr_alive_s1) != '0;

  // SAME-CLOCK RULES
  a_pair_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_col_valid == 2'b11 |-> sc_col_write[0] == sc_col_write[1]);
  a_pair_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_col_valid == 2'b11 |-> sc_col_bank[3:2] != sc_col_bank[9:8]);
  a_pair_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_col_valid == 2'b11 |-> sc_col_pos[1:0] != sc_col_pos[3:2]);
  a_column_beside_all_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_row_valid && !(sc_row_cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) |-> sc_col_valid == 2'b00);
  a_column_beside_row_bank_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_row_valid && sc_col_valid[0] && (sc_row_cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) |->
      sc_col_bank[5:0] != sc_row_bank);
  a_column_beside_row_bank_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_row_valid && sc_col_valid[1] && (sc_row_cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) |->
      sc_col_bank[11:6] != sc_row_bank);

  // STAGE 3 RECHECK
  a_column_flag_0 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[0] |-> column_flag(0));
  a_column_flag_1 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[1] |-> column_flag(1));
  a_row_flag :
  assert property (@(posedge clk) disable iff (!rst_n) sc_row_valid |-> row_flag());

  // NO COLUMN GRANTED TWICE
  a_no_repeat_0 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[0] |-> !repeated(0));
  a_no_repeat_1 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[1] |-> !repeated(1));

  // PICKED ROW IS OPEN
  a_open_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[0] |-> row_matches(0));
  a_open_row_1 :
  assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[1] |-> row_matches(1));

  // CHANNEL STOP, HELD POSITIONS AND POLICY
  a_stop_columns :
  assert property (@(posedge clk) disable iff (!rst_n) init_stop_q |-> sc_col_valid == 2'b00);
  a_stop_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_stop_q && sc_row_valid |-> sc_ref_ack || sc_init_ack);
  a_ack_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) sc_ref_ack || sc_init_ack |-> sc_row_valid);
  a_single_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_ref_ack && sc_init_ack));
  a_hold_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_col_valid[0] |-> !hold_q[sc_col_pos[1:0]]);
  a_hold_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_col_valid[1] |-> !hold_q[sc_col_pos[3:2]]);

  // AUTO-PRECHARGE
  // The pending masks of rsd_rq still hold the columns on the port. A merge can add write columns
  // after the scheduler saw them, so auto-precharge is checked as never early for reads only. Whether
  // the closed policy sets it depends on the hits the scheduler saw, which the unit bench checks.
  logic [1:0] col_rest;  // the entry keeps a pending column besides the one on the port

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic [ENTRY_W-1:0] entry;
      logic [3:0] others;
      entry = sc_col_entry[slot*ENTRY_W+:ENTRY_W];
      others = ~(4'b0001 << sc_col_pos[slot*2+:2]);
      col_rest[slot] = |((sc_col_write[slot] ? rq_wr_pend[entry*4+:4] : rq_rd_pend[entry*4+:4]) &
                         others);
    end
  end

  a_read_ap_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sc_col_valid & ~sc_col_write & sc_col_ap & col_rest) == 2'b00);

  // WATERMARKS
  a_enter_write :
  assert property (@(posedge clk) disable iff (!rst_n) !sc_write_mode ##1 sc_write_mode |-> $past(
      urgent_pulls_write || (!rd_urgent_live && wr_live && (write_count >= cfg_wr_high || !rd_live))
  ));
  a_leave_write :
  assert property (@(posedge clk) disable iff (!rst_n) sc_write_mode ##1 !sc_write_mode |-> $past(
      urgent_pulls_read ||
      (!wr_urgent_live && rd_live && ((write_count <= cfg_wr_low && !batch_live) || !wr_live))
  ));
  a_high_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sc_write_mode && write_count >= cfg_wr_high && wr_live && !rd_urgent_live |=>
      sc_write_mode);

endmodule

bind rsd_sched rsd_sched_checker #(
    .NUM_BANKS(NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROW_W(ROW_W)
) u_rsd_sched_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_row_policy(cfg_row_policy),
    .cfg_wr_high(cfg_wr_high),
    .cfg_wr_low(cfg_wr_low),
    .rq_rd_pend(rq_rd_pend),
    .rq_rd_issue(rq_rd_issue),
    .rq_rd_bank(rq_rd_bank),
    .rq_rd_row(rq_rd_row),
    .rq_rd_chunk(rq_rd_chunk),
    .rq_wr_pend(rq_wr_pend),
    .rq_wr_issue(rq_wr_issue),
    .rq_wr_bank(rq_wr_bank),
    .rq_wr_row(rq_wr_row),
    .rq_wr_chunk(rq_wr_chunk),
    .rq_hold_pos(rq_hold_pos),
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
    .sc_ref_ack(sc_ref_ack),
    .init_stop(init_stop),
    .sc_init_ack(sc_init_ack),
    .sc_row_valid(sc_row_valid),
    .sc_row_cmd(sc_row_cmd),
    .sc_row_bank(sc_row_bank),
    .sc_row_row(sc_row_row),
    .sc_col_valid(sc_col_valid),
    .sc_col_write(sc_col_write),
    .sc_col_ap(sc_col_ap),
    .sc_col_bank(sc_col_bank),
    .sc_col_col(sc_col_col),
    .sc_col_entry(sc_col_entry),
    .sc_col_pos(sc_col_pos),
    .sc_write_mode(sc_write_mode),
    .rd_live(rd_live),
    .wr_live(wr_live),
    .wr_alive_s1(wr_alive_s1),
    .rd_urgent_live(rd_urgent_live),
    .wr_urgent_live(wr_urgent_live),
    .urgent_pulls_read(urgent_pulls_read),
    .urgent_pulls_write(urgent_pulls_write)
);
