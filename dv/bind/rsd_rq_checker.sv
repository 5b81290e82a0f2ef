// Assertions on the handshakes, FIFOs, ordering and invariants of rsd_rq.
module rsd_rq_checker #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic axi_rd_valid,
    input logic rq_rd_ready,
    input logic rd_pick_valid,
    input logic wr_pick_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rd_entry,
    input logic rd_take,
    input logic wr_take,
    input logic wr_merge,
    input logic [$clog2(QUEUE_DEPTH)-1:0] wr_entry,
    input logic [$clog2(QUEUE_DEPTH)-1:0] merge_entry,
    input logic [QUEUE_DEPTH-1:0] merge_vector,
    input logic rq_wr_ready,
    input logic rmw_take,
    input logic rmw_alloc_valid,
    input logic rq_rmw_ready,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rmw_rentry,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_alloc_wentry,
    input logic [QUEUE_DEPTH-1:0] rd_valid,
    input logic [QUEUE_DEPTH-1:0] rd_rmw,
    input logic [QUEUE_DEPTH-1:0] wr_valid,
    input logic [QUEUE_DEPTH-1:0] wr_free,
    input logic [QUEUE_DEPTH-1:0] wr_rmw_open,
    input logic [QUEUE_DEPTH*(3+$clog2(QUEUE_DEPTH))-1:0] wr_owed,
    input logic [QUEUE_DEPTH*8-1:0] rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rd_row,
    input logic [QUEUE_DEPTH*3-1:0] rd_chunk,
    input logic [QUEUE_DEPTH*4-1:0] rd_pend,
    input logic [QUEUE_DEPTH*4-1:0] rd_forward,
    input logic [QUEUE_DEPTH*4*$clog2(QUEUE_DEPTH)-1:0] rd_src,
    input logic [QUEUE_DEPTH*8-1:0] wr_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] wr_row,
    input logic [QUEUE_DEPTH*3-1:0] wr_chunk,
    input logic [QUEUE_DEPTH*4-1:0] wr_pend,
    input logic [QUEUE_DEPTH*4-1:0] wr_whole,
    input logic axi_wr_valid,
    input logic [3:0] axi_wr_mask,
    input logic [127:0] axi_wr_strb,
    input logic [3:0] rmw_mask,
    input logic [QUEUE_DEPTH-1:0] rq_rd_done,
    input logic [QUEUE_DEPTH-1:0] rq_rmw_done,
    input logic axi_free_valid,
    input logic [$clog2(QUEUE_DEPTH)-1:0] axi_free_entry,
    input logic fill_valid,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older,
    input logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older,
    input logic pc_age_hold,
    input logic [13:0] cfg_urgent_age,
    input logic [13:0] cfg_age_cap,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic [QUEUE_DEPTH-1:0] rd_free,
    input logic [QUEUE_DEPTH*14-1:0] rd_age,
    input logic [QUEUE_DEPTH*14-1:0] wr_age,
    input logic rq_age_err,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [2*$clog2(QUEUE_DEPTH)-1:0] sc_col_entry,
    input logic [3:0] sc_col_pos,
    input logic [1:0] phy_rdata_valid,
    input logic [5:0] ret_count,
    input logic [1:0] ret_head,
    input logic [3:0] copy_done,
    input logic [4*$clog2(QUEUE_DEPTH)-1:0] copy_src,
    input logic [3:0] copy_engine_busy,
    input logic [4*$clog2(QUEUE_DEPTH)-1:0] copy_engine_src,
    input logic [1:0] decide_valid,
    input logic [8-1:0] decide_forward,
    input logic [8*$clog2(QUEUE_DEPTH)-1:0] decide_src
);

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int COLS = 4;
  localparam int OWED_W = ENTRY_W + 3;
  localparam int FIFO_DEPTH = 32;
  localparam int BANK_W = 6;

  // ACCEPTANCE ORDER
  // Every accepted chunk gets a sequence number. A write is older than a read
  // of the same clock, and an RMW read takes its write's number.
  longint sequence_q;
  longint rd_seq[QUEUE_DEPTH][COLS];
  longint wr_seq[QUEUE_DEPTH][COLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= 0;
    end else begin
      automatic longint next = sequence_q;
      automatic int target = wr_merge ? merge_entry : wr_entry;
      if (wr_take || wr_merge) begin
        for (int column = 0; column < COLS; column++) begin
          if (axi_wr_mask[column]) wr_seq[target][column] <= next;
        end
        next++;
      end
      if (rd_take) begin
        for (int column = 0; column < COLS; column++) rd_seq[rq_rd_entry][column] <= next;
        next++;
      end
      if (rmw_take) begin
        for (int column = 0; column < COLS; column++)
        rd_seq[rq_rmw_rentry][column] <= wr_seq[rmw_alloc_wentry][column];
      end
      sequence_q <= next;
    end
  end

  function automatic bit same_chunk_rw(int read, int write);
    return rd_bank[read*BANK_W+:BANK_W] == wr_bank[write*BANK_W+:BANK_W] &&
        rd_row[read*ROW_W+:ROW_W] == wr_row[write*ROW_W+:ROW_W] &&
        rd_chunk[read*3+:3] == wr_chunk[write*3+:3];
  endfunction

  function automatic bit same_chunk_ww(int write, int other);
    return wr_bank[write*BANK_W+:BANK_W] == wr_bank[other*BANK_W+:BANK_W] &&
        wr_row[write*ROW_W+:ROW_W] == wr_row[other*ROW_W+:ROW_W] &&
        wr_chunk[write*3+:3] == wr_chunk[other*3+:3];
  endfunction

  // HAZARD RULES ON EVERY GRANT
  logic [1:0] order_violation;
  logic [1:0] forwarded_read_issued;

  always_comb begin
    order_violation = '0;
    forwarded_read_issued = '0;
    for (int slot = 0; slot < 2; slot++) begin
      automatic int entry = sc_col_entry[slot*ENTRY_W+:ENTRY_W];
      automatic int pos = sc_col_pos[slot*2+:2];
      if (sc_col_valid[slot] && sc_col_write[slot]) begin
        for (int read = 0; read < QUEUE_DEPTH; read++) begin
          if (rd_valid[read] && rd_pend[read*COLS+pos] && same_chunk_rw(
                  read, entry
              ) && rd_seq[read][pos] < wr_seq[entry][pos])
            order_violation[slot] = 1'b1;
        end
        for (int other = 0; other < QUEUE_DEPTH; other++) begin
          if (other != entry && wr_valid[other] && wr_pend[other*COLS+pos] && same_chunk_ww(
                  entry, other
              ) && wr_seq[other][pos] < wr_seq[entry][pos])
            order_violation[slot] = 1'b1;
        end
      end
      if (sc_col_valid[slot] && !sc_col_write[slot]) begin
        for (int write = 0; write < QUEUE_DEPTH; write++) begin
          if (wr_valid[write] && wr_pend[write*COLS+pos] && same_chunk_rw(
                  entry, write
              ) && wr_seq[write][pos] < rd_seq[entry][pos])
            order_violation[slot] = 1'b1;
        end
        forwarded_read_issued[slot] = rd_forward[entry*COLS+pos];
      end
    end
  end

  // GRANTS OF ISSUABLE COLUMNS
  // The scheduler sees entry state one or two clocks late.
  logic [QUEUE_DEPTH*COLS-1:0] rd_issue_q1;
  logic [QUEUE_DEPTH*COLS-1:0] rd_issue_q2;
  logic [QUEUE_DEPTH*COLS-1:0] wr_issue_q1;
  logic [QUEUE_DEPTH*COLS-1:0] wr_issue_q2;
  logic [QUEUE_DEPTH*COLS-1:0] rd_issue_q3;
  logic [QUEUE_DEPTH*COLS-1:0] wr_issue_q3;
  logic [1:0] grant_stale_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issue_q1 <= '0;
      rd_issue_q2 <= '0;
      rd_issue_q3 <= '0;
      wr_issue_q1 <= '0;
      wr_issue_q2 <= '0;
      wr_issue_q3 <= '0;
    end else begin
      rd_issue_q1 <= rq_rd_issue;
      rd_issue_q2 <= rd_issue_q1;
      rd_issue_q3 <= rd_issue_q2;
      wr_issue_q1 <= rq_wr_issue;
      wr_issue_q2 <= wr_issue_q1;
      wr_issue_q3 <= wr_issue_q2;
    end
  end

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      automatic int index = sc_col_entry[slot*ENTRY_W+:ENTRY_W] * COLS + sc_col_pos[slot*2+:2];
      // The scheduler decides from entry state up to three clocks old.
      grant_stale_ok[slot] = sc_col_write[slot] ?
          (wr_issue_q1[index] || wr_issue_q2[index] || wr_issue_q3[index]) :
          (rd_issue_q1[index] || rd_issue_q2[index] || rd_issue_q3[index]);
    end
  end

  // OWED COPIES
  logic owed_underflow;
  logic freed_with_copy;

  always_comb begin
    owed_underflow  = 1'b0;
    freed_with_copy = 1'b0;
    for (int write = 0; write < QUEUE_DEPTH; write++) begin
      automatic int up = 0;
      automatic int down = 0;
      for (int index = 0; index < 2 * COLS; index++) begin
        if (decide_valid[index/COLS] && decide_forward[index] && decide_src[index*ENTRY_W+:ENTRY_W] == write)
          up++;
      end
      for (int position = 0; position < COLS; position++) begin
        if (copy_done[position] && copy_src[position*ENTRY_W+:ENTRY_W] == write) down++;
        if (wr_free[write] && copy_engine_busy[position] && copy_engine_src[position*ENTRY_W+:ENTRY_W] == write)
          freed_with_copy = 1'b1;
      end
      if (down > up + int'(wr_owed[write*OWED_W+:OWED_W])) owed_underflow = 1'b1;
      for (int read = 0; read < QUEUE_DEPTH; read++) begin
        for (int column = 0; column < COLS; column++) begin
          if (wr_free[write] && rd_valid[read] && rd_forward[read*COLS+column] &&
              rd_src[(read*COLS+column)*ENTRY_W+:ENTRY_W] == write)
            freed_with_copy = 1'b1;
        end
      end
    end
  end

  // AGE MATRICES
  logic age_matrix_bad;

  always_comb begin
    age_matrix_bad = 1'b0;
    for (int row = 0; row < QUEUE_DEPTH; row++) begin
      for (int column = 0; column < QUEUE_DEPTH; column++) begin
        if (row != column && rd_valid[row] && rd_valid[column] &&
            rq_rd_older[row*QUEUE_DEPTH+column] == rq_rd_older[column*QUEUE_DEPTH+row])
          age_matrix_bad = 1'b1;
        if (row != column && wr_valid[row] && wr_valid[column] &&
            rq_wr_older[row*QUEUE_DEPTH+column] == rq_wr_older[column*QUEUE_DEPTH+row])
          age_matrix_bad = 1'b1;
      end
    end
  end

  // RMW READS OWED
  // A write entry owes an RMW read while it has an unfilled partial column and no RMW read open.
  // Reads accepted after the chunk that made a column partial must find the RMW read allocated.
  logic [QUEUE_DEPTH-1:0] wr_owes;
  int free_count;
  int owed_count;
  logic chunk_partial;
  logic later_read_first;

  always_comb begin
    free_count = 0;
    owed_count = 0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      wr_owes[entry] = wr_valid[entry] && !wr_rmw_open[entry] &&
          (wr_pend[entry*COLS+:COLS] & ~wr_whole[entry*COLS+:COLS]) != '0;
      owed_count += int'(wr_owes[entry]);
      free_count += int'(!rd_valid[entry]);
    end
    chunk_partial = 1'b0;
    for (int column = 0; column < COLS; column++) begin
      if (axi_wr_mask[column] && !(&axi_wr_strb[column*32+:32])) chunk_partial = 1'b1;
    end
    later_read_first = 1'b0;
    if (rmw_take) begin
      for (int read = 0; read < QUEUE_DEPTH; read++) begin
        for (int column = 0; column < COLS; column++) begin
          if (rd_valid[read] && !rd_rmw[read] && rmw_mask[column] &&
              rd_seq[read][0] > wr_seq[rmw_alloc_wentry][column])
            later_read_first = 1'b1;
        end
      end
    end
  end

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_count >= owed_count);
  a_read_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> owed_count == 0);
  a_partial_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_take || wr_merge) && chunk_partial |-> free_count > owed_count);
  a_partial_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !((wr_take || wr_merge) && chunk_partial && rd_take));
  a_partial_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_merge && chunk_partial));
  a_rmw_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_take && rmw_take));
  a_rmw_before_later_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !later_read_first);
  a_rmw_age_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_take |=> rd_age[$past(rq_rmw_rentry)*14+:14] == wr_age[$past(rmw_alloc_wentry)*14+:14]);

  // TURNS OF READS AND PARTIAL WRITES
  // A read that was offered with an entry picked and not taken has waited until a read is taken.
  // Such a read goes ahead of partial chunks, and any other read gives way to one.
  logic waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited_q <= 1'b0;
    else waited_q <= axi_rd_valid && !rd_take && (waited_q || rd_pick_valid);
  end

  a_waited_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_take || wr_merge) && chunk_partial |-> !(waited_q && axi_rd_valid));
  a_waited_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      waited_q && axi_rd_valid && rd_pick_valid && owed_count == 0 |-> rd_take);
  // The room for a partial chunk is the margin of the clock before, less the read or partial chunk taken
  // in it, so a partial chunk can wait one clock longer than the margin alone would say.
  logic room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_q <= 1'b1;
    else room_q <= free_count - owed_count - int'(rd_take) - int'((wr_take || wr_merge) && chunk_partial) > 0;
  end

  a_partial_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) room_q |-> free_count > owed_count);
  a_partial_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wr_valid && chunk_partial && wr_pick_valid && !fill_valid && room_q &&
      !(waited_q && axi_rd_valid) |-> wr_take || wr_merge);

  // ALLOCATION AND RELEASE
  a_rd_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) rq_rd_ready |-> !rd_valid[rq_rd_entry]);
  a_rmw_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) rq_rmw_ready |-> !rd_valid[rq_rmw_rentry]);
  // A partial chunk enters only with a read entry free for its RMW read, so rsd_rmw never waits
  a_rmw_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_alloc_valid |-> rq_rmw_ready);
  a_rmw_not_double :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rmw_take |-> rq_rd_entry != rq_rmw_rentry);
  a_wr_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> !wr_valid[wr_entry]);
  a_merge_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_merge |-> wr_valid[merge_entry] && !wr_rmw_open[merge_entry]);
  a_merge_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merge_vector));
  a_merge_no_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_merge |-> (wr_pend[merge_entry*COLS+:COLS] & ~wr_whole[merge_entry*COLS+:COLS]) == '0);
  a_merge_rmw_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_merge && rmw_take && (merge_entry == rmw_alloc_wentry)));
  a_rmw_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_take |-> wr_valid[rmw_alloc_wentry] && !wr_rmw_open[rmw_alloc_wentry] && rmw_mask != '0);
  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_free_valid |-> rd_valid[axi_free_entry] && !rd_rmw[axi_free_entry] && rq_rd_done[axi_free_entry]);
  a_fill_blocks_axi :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !rq_wr_ready);
  a_done_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_rd_done & rq_rmw_done) == '0);

  // FORWARDING COPIES
  a_owed_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_underflow);
  a_source_held :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_with_copy);

  // GRANTS
  a_grant_issuable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sc_col_valid[0] |-> grant_stale_ok[0]) and (sc_col_valid[1] |-> grant_stale_ok[1]));
  a_grant_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
      &sc_col_valid |-> sc_col_pos[1:0] != sc_col_pos[3:2] && sc_col_write[0] == sc_col_write[1]);
  a_hazard_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_violation == '0);
  a_no_rd_of_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) forwarded_read_issued == '0);
  a_age_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) !age_matrix_bad);

  // AGE HOLD
  // Urgency is registered from the age, so a hold shows two clocks later. An AXI chunk allocated
  // under the hold starts at age 0, which is urgent only for a zero threshold. An RMW read starts
  // with its write's age and may turn urgent under the hold.
  logic [QUEUE_DEPTH-1:0] rmw_alloc_now;

  always_comb begin
    rmw_alloc_now = '0;
    if (rmw_take) rmw_alloc_now[rq_rmw_rentry] = 1'b1;
  end

  a_hold_no_new_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(pc_age_hold, 2) && $past(cfg_urgent_age) == $past(cfg_urgent_age, 2) && $past(cfg_urgent_age) != '0
      |-> (rq_rd_urgent & ~$past(rq_rd_urgent) & ~$past(rmw_alloc_now, 2)) == '0 &&
          (rq_wr_urgent & ~$past(rq_wr_urgent)) == '0);

  // WAIT COUNTS
  // Each entry counts the clocks after its allocation clock in which the hold is low, which is the
  // wait that the queue's urgency and age-cap error must follow. An RMW read takes over the count
  // its write reaches at the same edge.
  localparam int WAIT_W = 32;
  logic [WAIT_W-1:0] rd_wait_q[QUEUE_DEPTH];
  logic [WAIT_W-1:0] wr_wait_q[QUEUE_DEPTH];
  logic [WAIT_W-1:0] wr_wait_d[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] rd_alloc_now;
  logic [QUEUE_DEPTH-1:0] wr_alloc_now;
  logic [QUEUE_DEPTH-1:0] rd_urgent_expect;
  logic [QUEUE_DEPTH-1:0] wr_urgent_expect;
  logic over_cap_now;

  always_comb begin
    rd_alloc_now = '0;
    wr_alloc_now = '0;
    if (rd_take) rd_alloc_now[rq_rd_entry] = 1'b1;
    if (rmw_take) rd_alloc_now[rq_rmw_rentry] = 1'b1;
    if (wr_take) wr_alloc_now[wr_entry] = 1'b1;
    over_cap_now = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      rd_urgent_expect[entry] = rd_valid[entry] && !rd_free[entry] && !rd_alloc_now[entry] &&
          rd_wait_q[entry] >= WAIT_W'(cfg_urgent_age);
      wr_urgent_expect[entry] = wr_valid[entry] && !wr_free[entry] && !wr_alloc_now[entry] &&
          wr_wait_q[entry] >= WAIT_W'(cfg_urgent_age);
      if (rd_valid[entry] && (|rd_pend[entry*COLS+:COLS]) && !rd_alloc_now[entry] &&
          rd_wait_q[entry] >= WAIT_W'(cfg_age_cap))
        over_cap_now = 1'b1;
      if (wr_valid[entry] && (|wr_pend[entry*COLS+:COLS]) && !wr_alloc_now[entry] &&
          wr_wait_q[entry] >= WAIT_W'(cfg_age_cap))
        over_cap_now = 1'b1;
      wr_wait_d[entry] = wr_wait_q[entry];
      if (wr_alloc_now[entry]) wr_wait_d[entry] = '0;
      else if (wr_valid[entry] && !pc_age_hold && wr_wait_q[entry] != '1) wr_wait_d[entry] = wr_wait_q[entry] + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        rd_wait_q[entry] <= '0;
        wr_wait_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (rmw_alloc_now[entry]) rd_wait_q[entry] <= wr_wait_d[rmw_alloc_wentry];
        else if (rd_alloc_now[entry]) rd_wait_q[entry] <= '0;
        else if (rd_valid[entry] && !pc_age_hold && rd_wait_q[entry] != '1) rd_wait_q[entry] <= rd_wait_q[entry] + 1;
        wr_wait_q[entry] <= wr_wait_d[entry];
      end
    end
  end

  a_urgent_from_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_rd_urgent == $past(rd_urgent_expect) && rq_wr_urgent == $past(wr_urgent_expect));
  a_age_err_from_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rq_age_err == $past(over_cap_now, 2));

  // RETURN TAGS
  a_ret_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_count == FIFO_DEPTH |-> !(|(sc_col_valid & ~sc_col_write)) || (|phy_rdata_valid));
  a_ret_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ret_count <= FIFO_DEPTH);
  a_ret_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      |phy_rdata_valid |-> ret_count != 0 && phy_rdata_valid == ret_head);

endmodule

bind rsd_rq rsd_rq_checker #(
    .NUM_BANKS(NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROW_W(ROW_W)
) u_rq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .axi_rd_valid(axi_rd_valid),
    .rq_rd_ready(rq_rd_ready),
    .rd_pick_valid(u_alloc.rd_pick_valid_q),
    .wr_pick_valid(u_alloc.wr_pick_valid_q),
    .rq_rd_entry(rq_rd_entry),
    .rd_take(rd_take),
    .wr_take(wr_take),
    .wr_merge(wr_merge),
    .wr_entry(wr_entry),
    .merge_entry(merge_entry),
    .merge_vector(u_wrent.merge_vector),
    .rq_wr_ready(rq_wr_ready),
    .rmw_take(rmw_take),
    .rmw_alloc_valid(rmw_alloc_valid),
    .rq_rmw_ready(rq_rmw_ready),
    .rq_rmw_rentry(rq_rmw_rentry),
    .rmw_alloc_wentry(rmw_alloc_wentry),
    .rd_valid(rd_valid),
    .rd_rmw(rd_rmw),
    .wr_valid(wr_valid),
    .wr_free(wr_free),
    .wr_rmw_open(u_wrent.rmw_open_q),
    .wr_owed(u_wrent.owed_q),
    .rd_bank(rd_bank),
    .rd_row(rd_row),
    .rd_chunk(rd_chunk),
    .rd_pend(rd_pend),
    .rd_forward(rd_forward),
    .rd_src(rd_src),
    .wr_bank(wr_bank),
    .wr_row(wr_row),
    .wr_chunk(wr_chunk),
    .wr_pend(wr_pend),
    .wr_whole(wr_whole),
    .axi_wr_valid(axi_wr_valid),
    .axi_wr_mask(axi_wr_mask),
    .axi_wr_strb(axi_wr_strb),
    .rmw_mask(rmw_mask),
    .rq_rd_done(rq_rd_done),
    .rq_rmw_done(rq_rmw_done),
    .axi_free_valid(axi_free_valid),
    .axi_free_entry(axi_free_entry),
    .fill_valid(fill_valid),
    .rq_rd_issue(rq_rd_issue),
    .rq_wr_issue(rq_wr_issue),
    .rq_rd_older(rq_rd_older),
    .rq_wr_older(rq_wr_older),
    .pc_age_hold(pc_age_hold),
    .cfg_urgent_age(cfg_urgent_age),
    .cfg_age_cap(cfg_age_cap),
    .rq_rd_urgent(rq_rd_urgent),
    .rq_wr_urgent(rq_wr_urgent),
    .rd_free(rd_free),
    .rd_age(u_rd_age.age_q),
    .wr_age(u_wr_age.age_q),
    .rq_age_err(rq_age_err),
    .sc_col_valid(sc_col_valid),
    .sc_col_write(sc_col_write),
    .sc_col_entry(sc_col_entry),
    .sc_col_pos(sc_col_pos),
    .phy_rdata_valid(phy_rdata_valid),
    .ret_count(u_ret.count_q),
    .ret_head({
      u_ret.head_pair[2*(1+$clog2(QUEUE_DEPTH)+2)-1], u_ret.head_pair[(1+$clog2(QUEUE_DEPTH)+2)-1]
    }),
    .copy_done(copy_done),
    .copy_src(copy_src),
    .copy_engine_busy({
      u_fwd.g_engine[3].state_q != 0,
      u_fwd.g_engine[2].state_q != 0,
      u_fwd.g_engine[1].state_q != 0,
      u_fwd.g_engine[0].state_q != 0
    }),
    .copy_engine_src({
      u_fwd.g_engine[3].src_q,
      u_fwd.g_engine[2].src_q,
      u_fwd.g_engine[1].src_q,
      u_fwd.g_engine[0].src_q
    }),
    .decide_valid(decide_valid),
    .decide_forward(decide_forward),
    .decide_src(decide_src)
);
