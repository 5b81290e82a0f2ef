module tb_sched;

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  parameter int NUM_BANKS = 48;
  parameter int QUEUE_DEPTH = 32;
  parameter int ROW_W = 15;

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int COLS = RSD_CHUNK_COLS;
  localparam int CLOCK_NS = 10;

  // TEST SETTINGS
  string test_name;
  int seed;
  int run_clocks;
  int drain_clocks;
  int bank_span;  // banks in use
  int rows_per_bank;
  int read_percent;  // chance of a new read chunk per clock
  int write_percent;
  int partial_percent;  // writes that wait for an RMW fill
  int block_percent;  // columns held by an ordering hazard for a while
  int rmw_percent;  // partial writes filled by an RMW read of the read queue
  int hold_percent;
  int urgent_age;
  int watchdog;
  int ref_interval;  // 0 disables the refresh model
  int ref_burst;  // requests at ref_interval before a pause of ref_pause clocks, 0 for no pause
  int ref_pause;
  int forced_percent;
  int stop_interval;  // 0 disables channel stops
  logic [RSD_POLICY_W-1:0] policy;
  int wr_high;
  int wr_low;
  int idle_close;
  bit full_chunks;  // every chunk has all four columns
  int reset_period;  // clocks between resets under traffic, 0 for none
  int resets;
  bit sequential;  // reads walk the bank groups and chunks of one row, as a stream does
  bit hot_row;  // reads hit one row of one bank, writes go to another row of that bank
  int lone_percent;  // reads of a hot-row test that go to the other row
  longint stream_count;
  real min_columns;  // columns per clock the test must reach
  int t_ras;  // tRAS in slots
  longint t_ras_ps;  // the limit the timing checker holds tRAS to
  int t_rcd;  // tRCD in slots
  longint min_forced_beside_act;
  bit two_rows;  // single-column reads and writes to two rows of one bank
  int gap_max;  // clocks between two requests, drawn up to this, 0 for the percentages
  int request_limit;  // requests per run of traffic, 0 for no limit
  int rcd_sweep[$];  // tRCD values run one after another, each after a reset
  longint min_late_acts;
  int rmw_rounds;  // rounds of the directed RMW order test, 0 for random traffic

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint clock_count;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2) clk = ~clk;
  end

  // DESIGN SIGNALS
  logic [RSD_POLICY_W-1:0] cfg_row_policy;
  logic [ENTRY_W:0] cfg_wr_high;
  logic [ENTRY_W:0] cfg_wr_low;
  logic [RSD_TIMER_W-1:0] cfg_idle_close;
  logic [QUEUE_DEPTH*COLS-1:0] rq_rd_pend;
  logic [QUEUE_DEPTH*COLS-1:0] rq_rd_issue;
  logic [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  logic [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  logic [QUEUE_DEPTH-1:0] rq_rd_hit;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  logic [QUEUE_DEPTH-1:0] rq_rd_urgent;
  logic [QUEUE_DEPTH*COLS-1:0] rq_wr_pend;
  logic [QUEUE_DEPTH*COLS-1:0] rq_wr_issue;
  logic [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  logic [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  logic [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  logic [QUEUE_DEPTH-1:0] rq_wr_hit;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  logic [QUEUE_DEPTH-1:0] rq_wr_urgent;
  logic [COLS-1:0] rq_hold_pos;
  logic [NUM_BANKS-1:0] bk_open;
  logic [NUM_BANKS*ROW_W-1:0] bk_row;
  logic [NUM_BANKS-1:0] bk_act_ok;
  logic [NUM_BANKS-1:0] bk_idle;
  logic [NUM_BANKS-1:0] bk_pre_ok;
  logic [NUM_BANKS-1:0] bk_refpb_ok;
  logic [2*NUM_BANKS-1:0] bk_rd_ok;
  logic [2*NUM_BANKS-1:0] bk_wr_ok;
  logic bk_prea_ok;
  logic bk_refab_ok;
  logic bk_mrs_ok;
  logic bk_sre_ok;
  logic bk_srx_ok;
  logic ref_req_valid;
  logic [RSD_ROW_CMD_W-1:0] ref_req_cmd;
  logic [RSD_BANK_W-1:0] ref_req_bank;
  logic ref_req_forced;
  logic sc_ref_ack;
  logic init_stop;
  logic init_req_valid;
  logic [RSD_ROW_CMD_W-1:0] init_req_cmd;
  logic [RSD_MR_NUM_W-1:0] init_req_mr;
  logic [RSD_MR_VALUE_W-1:0] init_req_value;
  logic sc_init_ack;
  logic sc_row_valid;
  logic [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  logic [RSD_BANK_W-1:0] sc_row_bank;
  logic [ROW_W-1:0] sc_row_row;
  logic [RSD_MR_NUM_W-1:0] sc_row_mr;
  logic [RSD_MR_VALUE_W-1:0] sc_row_value;
  logic [1:0] sc_col_valid;
  logic [1:0] sc_col_write;
  logic [1:0] sc_col_ap;
  logic [2*RSD_BANK_W-1:0] sc_col_bank;
  logic [2*RSD_COL_W-1:0] sc_col_col;
  logic [2*ENTRY_W-1:0] sc_col_entry;
  logic [2*RSD_POS_W-1:0] sc_col_pos;
  logic sc_write_mode;
  logic sc_stat_turnaround;
  logic [1:0] sc_stat_row_hit;

  assign cfg_row_policy = policy;
  assign cfg_wr_high = wr_high[ENTRY_W:0];
  assign cfg_wr_low = wr_low[ENTRY_W:0];
  assign cfg_idle_close = idle_close[RSD_TIMER_W-1:0];

  rsd_sched #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_policy(cfg_row_policy),
      .cfg_wr_high(cfg_wr_high),
      .cfg_wr_low(cfg_wr_low),
      .cfg_idle_close(cfg_idle_close),
      .cfg_t_rcd(RSD_TIMER_W'(t_rcd)),
      .cfg_t_ccdl(RSD_TIMER_W'(RSD_TCCDL_SL)),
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
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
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

  // BANK STATE
  logic bk_in_sr;

  rsd_bank #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(RSD_TIMER_W'(t_rcd)),
      .cfg_t_rp(RSD_TIMER_W'(RSD_TRP_SL)),
      .cfg_t_ras(RSD_TIMER_W'(t_ras)),
      .cfg_t_rc(RSD_TIMER_W'(RSD_TRC_SL)),
      .cfg_t_rrds(RSD_TIMER_W'(RSD_TRRDS_SL)),
      .cfg_t_rrdl(RSD_TIMER_W'(RSD_TRRDL_SL)),
      .cfg_t_faw(RSD_TIMER_W'(RSD_TFAW_SL)),
      .cfg_t_ccdl(RSD_TIMER_W'(RSD_TCCDL_SL)),
      .cfg_t_rtp(RSD_TIMER_W'(RSD_TRTP_SL)),
      .cfg_t_rd2wr(RSD_TIMER_W'(RSD_TRD2WR_SL)),
      .cfg_t_wr2rds(RSD_TIMER_W'(RSD_TWR2RDS_SL)),
      .cfg_t_wr2rdl(RSD_TIMER_W'(RSD_TWR2RDL_SL)),
      .cfg_t_wr2pre(RSD_TIMER_W'(RSD_TWR2PRE_SL)),
      .cfg_t_rfcpb(RSD_TIMER_W'(RSD_TRFCPB_SL)),
      .cfg_t_rfcab(RSD_TIMER_W'(RSD_TRFCAB_SL)),
      .cfg_t_rrefd(RSD_TIMER_W'(RSD_TRREFD_SL)),
      .cfg_t_xs(RSD_TIMER_W'(RSD_TXS_SL)),
      .cfg_t_ckesr(RSD_TIMER_W'(RSD_TCKESR_SL)),
      .cfg_t_mrd(RSD_TIMER_W'(RSD_TMRD_SL)),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .bk_in_sr(bk_in_sr)
  );

  sched_timing_checker #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .sc_col_col(sc_col_col),
      .t_ras_ps(t_ras_ps),
      .t_rcd_ps(longint'(t_rcd) * RSD_SLOT_PS)
  );

  // FAILURE REPORTING
  int errors;
  string first_error;

  function automatic void fail(string what);
    string text;
    text = $sformatf("%s (clock %0d)", what, clock_count);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 10) $display("error: %s", text);
  endfunction

  // QUEUE MODEL
  typedef struct {
    bit valid;
    int bank;
    int row;
    int chunk;
    bit [COLS-1:0] pend;
    longint blocked_until[COLS];
    longint ready_at;  // write data whole from this clock
    longint alloc_at;
    longint seq;
    bit rmw;
    int owner;  // write entry an RMW read fills
    bit fill_wait;  // write waits for its RMW read
    longint after_seq;  // read that must finish first, -1 for none
    bit hazard;  // columns wait for that read, as for an ordering hazard
    longint free_at;  // read entry stays until its data drains
  } entry_t;

  entry_t rd_q[QUEUE_DEPTH];
  entry_t wr_q[QUEUE_DEPTH];
  longint next_seq;
  longint next_request_at;
  longint served_columns;
  longint issued_reads;
  longint issued_writes;
  longint lone_reads;  // read columns to the other row of a hot-row test
  longint allocated;
  longint rmw_reads;
  longint turnarounds;
  longint row_hits;
  int last_act_row[NUM_BANKS];
  logic [COLS-1:0] hold_prev;
  longint expect_turnarounds;
  longint expect_row_hits;
  longint pair_clocks;
  bit last_dir;
  bit row_used[NUM_BANKS];
  bit traffic_on;

  function automatic int pick_bank();
    int b;
    b = $urandom_range(0, bank_span - 1);
    // Spread the banks in use over the bank groups and stack IDs.
    return (b * 7) % NUM_BANKS;
  endfunction

  localparam int HOT_BANK = 5;

  function automatic entry_t new_entry(bit is_write);
    entry_t e;
    e.valid = 1;
    e.bank  = pick_bank();
    e.row   = $urandom_range(0, rows_per_bank - 1) * 37 + e.bank;
    e.chunk = $urandom_range(0, 7);
    if (hot_row) begin
      e.bank = HOT_BANK;
      e.row  = (is_write || $urandom_range(0, 99) < lone_percent) ? 1 : 0;
    end
    if (two_rows) begin
      e.bank = HOT_BANK;
      e.row  = 26424 + 7 * $urandom_range(0, 1);
    end
    if (sequential) begin
      e.bank  = (stream_count % 4) << RSD_BA_W;
      e.chunk = (stream_count / 4) % 8;
      e.row   = stream_count / 32;
      stream_count++;
    end
    e.pend = full_chunks ? 4'hf : 4'($urandom_range(1, 15));
    if (two_rows) e.pend = 4'(1 << $urandom_range(0, 3));
    for (int p = 0; p < COLS; p++) begin
      e.blocked_until[p] = ($urandom_range(0, 99) < block_percent) ?
          clock_count + $urandom_range(1, 60) : 0;
    end
    e.ready_at = (is_write && $urandom_range(0, 99) < partial_percent) ?
        clock_count + $urandom_range(20, 120) : 0;
    e.alloc_at = clock_count;
    e.seq = next_seq++;
    e.rmw = 0;
    e.owner = -1;
    e.fill_wait = 0;
    e.after_seq = -1;
    e.hazard = 0;
    e.free_at = -1;
    allocated++;
    return e;
  endfunction

  // RMW READS
  // An RMW read covers the columns of its write chunk and takes the write's age, as rsd_rq gives it,
  // so it goes before every read accepted after that chunk. The write waits for its fill until the
  // last column of the read has issued.
  localparam longint NEVER = longint'(1) << 62;
  localparam int FILL_CLOCKS = 2;

  function automatic bit read_pending(longint seq);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (rd_q[e].valid && !rd_q[e].rmw && rd_q[e].seq == seq && rd_q[e].pend != 0) return 1;
    end
    return 0;
  endfunction

  function automatic int add_rmw_read(int write_entry);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (!rd_q[e].valid) begin
        rd_q[e] = wr_q[write_entry];
        rd_q[e].rmw = 1;
        rd_q[e].owner = write_entry;
        rd_q[e].ready_at = 0;
        for (int p = 0; p < COLS; p++) begin
          rd_q[e].blocked_until[p] = ($urandom_range(0, 99) < block_percent) ?
              clock_count + $urandom_range(1, 60) : 0;
        end
        wr_q[write_entry].fill_wait = 1;
        wr_q[write_entry].ready_at = NEVER;
        rmw_reads++;
        return e;
      end
    end
    return -1;
  endfunction

  function automatic void add_write(int write_entry);
    wr_q[write_entry] = new_entry(1);
    if (wr_q[write_entry].ready_at != 0 && $urandom_range(0, 99) < rmw_percent)
      void'(add_rmw_read(write_entry));
  endfunction

  function automatic bit can_issue(entry_t e, int p);
    return e.valid && e.pend[p] && clock_count >= e.blocked_until[p] && clock_count >= e.ready_at &&
        !(e.hazard && read_pending(e.after_seq));
  endfunction

  // Auto-precharge only on the column that leaves its entry with nothing pending. Under the closed
  // policy (value 3 acts as closed) that column carries it unless another entry hits the row. The
  // scheduler sees the queues three clocks late, so an entry whose column went to the bank in the
  // last four clocks may still count as a hit.
  longint id_col_at[2*QUEUE_DEPTH];  // last column of each entry, reads then writes
  int id_col_bank[2*QUEUE_DEPTH];

  function automatic bit other_hit(int id, int bank, int row);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (e != id && rd_q[e].valid && rd_q[e].pend != 0 && rd_q[e].bank == bank && rd_q[e].row == row)
        return 1;
      if (e + QUEUE_DEPTH != id && wr_q[e].valid && wr_q[e].pend != 0 && wr_q[e].bank == bank &&
          wr_q[e].row == row)
        return 1;
    end
    return 0;
  endfunction

  function automatic void check_ap(int slot, int id, int bank, int row, bit [COLS-1:0] pend_after);
    bit recent;
    recent = 0;
    for (int other = 0; other < 2 * QUEUE_DEPTH; other++) begin
      if (other != id && id_col_bank[other] == bank && clock_count - id_col_at[other] <= 4) recent = 1;
    end
    if (sc_col_ap[slot] && pend_after != 0)
      fail($sformatf("auto-precharge with columns %b of the entry still pending", pend_after));
    if ((policy == RSD_POLICY_CLOSED || policy == 2'd3) && !sc_col_ap[slot] && pend_after == 0 &&
        !recent && !other_hit(id, bank, row))
      fail("closed page: last column of an entry without auto-precharge");
    id_col_at[id]   = clock_count;
    id_col_bank[id] = bank;
  endfunction

  // ROWS OPENED FOR URGENT ENTRIES
  // An ACT for the row of the oldest urgent entry of the mode's direction with an issuable column
  // opens the row for that entry, which no younger entry of its direction may close. So does an ACT
  // for the oldest urgent entry of the other direction, when that entry was urgent in the queue state
  // the ACT was picked from. In the two-row tests a PRE on the row slot fails while that entry still
  // has a column pending, whichever mode the ACT went out in. An ACT at least LATE_ACT clocks into its
  // mode cannot finish its chunk inside the window, so the extension must carry it.
  localparam int LATE_ACT = 20;
  localparam int PICK_CLOCKS = 4;  // from a queue state to its ACT on the port, and one clock more
  int opened_id[NUM_BANKS];  // reads 0 to QUEUE_DEPTH-1, then writes, -1 for none
  longint opened_seq[NUM_BANKS];
  longint late_acts;
  longint max_wait;  // clocks from allocation to the last column of an entry
  longint mode_since;
  bit mode_prev;

  function automatic int oldest_urgent(bit is_write);
    int found;
    longint seq;
    found = -1;
    seq = 0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      entry_t q;
      bit ready;
      q = is_write ? wr_q[e] : rd_q[e];
      ready = 0;
      for (int p = 0; p < COLS; p++) if (can_issue(q, p)) ready = 1;
      if (ready && clock_count - q.alloc_at >= urgent_age && (found < 0 || q.seq < seq)) begin
        found = e;
        seq = q.seq;
      end
    end
    return found;
  endfunction

  task automatic note_act(int bank, int row);
    int e;
    bit is_write;
    opened_id[bank] = -1;
    e = -1;
    is_write = sc_write_mode;
    for (int side = 0; side < 2 && e < 0; side++) begin
      is_write = (side == 0) ? sc_write_mode : !sc_write_mode;
      e = oldest_urgent(is_write);
      if (e >= 0 && (is_write ? (wr_q[e].bank != bank || wr_q[e].row != row) :
                     (rd_q[e].bank != bank || rd_q[e].row != row)))
        e = -1;
      if (e >= 0 && side == 1 && clock_count - (is_write ? wr_q[e].alloc_at : rd_q[e].alloc_at) <
          urgent_age + PICK_CLOCKS)
        e = -1;
    end
    if (e >= 0) begin
      opened_id[bank]  = is_write ? e + QUEUE_DEPTH : e;
      opened_seq[bank] = is_write ? wr_q[e].seq : rd_q[e].seq;
      if (clock_count - mode_since >= LATE_ACT) late_acts++;
    end
  endtask

  task automatic check_pre(int bank);
    entry_t q;
    string kind;
    if (opened_id[bank] < 0) return;
    q = (opened_id[bank] >= QUEUE_DEPTH) ? wr_q[opened_id[bank]-QUEUE_DEPTH] : rd_q[opened_id[bank]];
    kind = (opened_id[bank] >= QUEUE_DEPTH) ? "write" : "read";
    if (two_rows && q.valid && q.seq == opened_seq[bank] && q.pend != 0)
      fail($sformatf("bank %0d closed with columns %b of the urgent %s it was opened for", bank, q.pend,
                     kind));
    opened_id[bank] = -1;
  endtask

  // Grants on the port are checked and cleared with a one-clock delay, as rsd_rq does.
  task automatic take_grant(int slot);
    int e;
    int p;
    int b;
    bit is_write;
    e = sc_col_entry[slot*ENTRY_W+:ENTRY_W];
    p = sc_col_pos[slot*RSD_POS_W+:RSD_POS_W];
    b = sc_col_bank[slot*RSD_BANK_W+:RSD_BANK_W];
    is_write = sc_col_write[slot];
    if (sc_col_col[slot*RSD_COL_W+:RSD_POS_W] != p[RSD_POS_W-1:0]) fail("column position mismatch");
    if (hold_prev[p]) fail($sformatf("column at held position %0d", p));
    if (is_write) begin
      if (!can_issue(wr_q[e], p)) fail($sformatf("write entry %0d pos %0d not issuable", e, p));
      if (wr_q[e].bank != b) fail("write bank mismatch");
      if (wr_q[e].chunk != sc_col_col[slot*RSD_COL_W+RSD_POS_W+:RSD_CHUNK_W])
        fail("write chunk mismatch");
      if (last_act_row[b] != wr_q[e].row) fail($sformatf("write to bank %0d row mismatch", b));
      wr_q[e].pend[p] = 0;
      if (wr_q[e].pend == 0 && clock_count - wr_q[e].alloc_at > max_wait)
        max_wait = clock_count - wr_q[e].alloc_at;
      check_ap(slot, e + QUEUE_DEPTH, b, wr_q[e].row, wr_q[e].pend);
      issued_writes++;
    end else begin
      if (!can_issue(rd_q[e], p)) fail($sformatf("read entry %0d pos %0d not issuable", e, p));
      if (rd_q[e].bank != b) fail("read bank mismatch");
      if (rd_q[e].chunk != sc_col_col[slot*RSD_COL_W+RSD_POS_W+:RSD_CHUNK_W])
        fail("read chunk mismatch");
      if (last_act_row[b] != rd_q[e].row) fail($sformatf("read to bank %0d row mismatch", b));
      if (rd_q[e].after_seq >= 0 && read_pending(rd_q[e].after_seq))
        fail($sformatf("read entry %0d issued ahead of the older urgent miss of its bank", e));
      rd_q[e].pend[p] = 0;
      if (rd_q[e].pend == 0 && clock_count - rd_q[e].alloc_at > max_wait)
        max_wait = clock_count - rd_q[e].alloc_at;
      if (rd_q[e].rmw && rd_q[e].pend == 0 && wr_q[rd_q[e].owner].fill_wait) begin
        wr_q[rd_q[e].owner].fill_wait = 0;
        wr_q[rd_q[e].owner].ready_at = clock_count + FILL_CLOCKS;
      end
      check_ap(slot, e, b, rd_q[e].row, rd_q[e].pend);
      if (hot_row && rd_q[e].row == 1) lone_reads++;
      issued_reads++;
    end
    served_columns++;
  endtask

  task automatic drive_queues();
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < COLS; p++) begin
        rq_rd_pend[e*COLS+p]  <= rd_q[e].valid && rd_q[e].pend[p];
        rq_rd_issue[e*COLS+p] <= can_issue(rd_q[e], p);
        rq_wr_pend[e*COLS+p]  <= wr_q[e].valid && wr_q[e].pend[p];
        rq_wr_issue[e*COLS+p] <= can_issue(wr_q[e], p);
      end
      rq_rd_bank[e*RSD_BANK_W+:RSD_BANK_W] <= RSD_BANK_W'(rd_q[e].bank);
      rq_rd_row[e*ROW_W+:ROW_W] <= ROW_W'(rd_q[e].row);
      rq_rd_chunk[e*RSD_CHUNK_W+:RSD_CHUNK_W] <= RSD_CHUNK_W'(rd_q[e].chunk);
      rq_rd_hit[e] <= rd_q[e].valid && bk_open[rd_q[e].bank] &&
          bk_row[rd_q[e].bank*ROW_W+:ROW_W] == ROW_W'(rd_q[e].row);
      rq_rd_urgent[e] <= rd_q[e].valid && (clock_count - rd_q[e].alloc_at >= urgent_age);
      rq_wr_bank[e*RSD_BANK_W+:RSD_BANK_W] <= RSD_BANK_W'(wr_q[e].bank);
      rq_wr_row[e*ROW_W+:ROW_W] <= ROW_W'(wr_q[e].row);
      rq_wr_chunk[e*RSD_CHUNK_W+:RSD_CHUNK_W] <= RSD_CHUNK_W'(wr_q[e].chunk);
      rq_wr_hit[e] <= wr_q[e].valid && bk_open[wr_q[e].bank] &&
          bk_row[wr_q[e].bank*ROW_W+:ROW_W] == ROW_W'(wr_q[e].row);
      rq_wr_urgent[e] <= wr_q[e].valid && (clock_count - wr_q[e].alloc_at >= urgent_age);
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        rq_rd_older[e*QUEUE_DEPTH+j] <= rd_q[e].valid && rd_q[j].valid && rd_q[j].seq < rd_q[e].seq;
        rq_wr_older[e*QUEUE_DEPTH+j] <= wr_q[e].valid && wr_q[j].valid && wr_q[j].seq < wr_q[e].seq;
      end
    end
  endtask

  // DIRECTED RMW ORDER
  // A round opens row A of the hot bank with one read. Then a read of row B of that bank, a partial
  // write to row A and the write's RMW read are queued in one clock, all urgent. The RMW read is younger
  // than the read miss, so the miss must have its PRE and its column first. In even rounds the RMW
  // read's column also waits for the miss, as when its write waits behind that read in column order,
  // so a PRE held back for the RMW read would never go out.
  localparam int RMW_ROW = 300;
  int rmw_round;
  int rmw_phase;

  function automatic bit queues_empty();
    for (int e = 0; e < QUEUE_DEPTH; e++) if (rd_q[e].valid || wr_q[e].valid) return 0;
    return 1;
  endfunction

  function automatic entry_t directed_entry(bit is_write, int row, int chunk);
    entry_t e;
    e = new_entry(is_write);
    e.bank = HOT_BANK;
    e.row = row;
    e.chunk = chunk;
    e.pend = 4'b0001;
    for (int p = 0; p < COLS; p++) e.blocked_until[p] = 0;
    e.ready_at = 0;
    return e;
  endfunction

  task automatic rmw_order_step();
    int row_a;
    int rmw_entry;
    row_a = RMW_ROW + 2 * rmw_round;
    case (rmw_phase)
      0: begin
        if (rmw_round < rmw_rounds && queues_empty()) begin
          rd_q[0] = directed_entry(0, row_a, 0);
          rmw_phase = 1;
        end
      end
      1: begin
        if (queues_empty() && bk_open[HOT_BANK] && bk_row[HOT_BANK*ROW_W+:ROW_W] == ROW_W'(row_a)) begin
          rd_q[0] = directed_entry(0, row_a + 1, 1);
          wr_q[0] = directed_entry(1, row_a, 2);
          rmw_entry = add_rmw_read(0);
          if (rmw_entry != 1) fail("RMW read not placed");
          rd_q[1].after_seq = rd_q[0].seq;
          rd_q[1].hazard = rmw_round % 2 == 0;
          rmw_phase = 2;
        end
      end
      default: begin
        if (queues_empty()) begin
          rmw_round++;
          rmw_phase = 0;
        end
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (sc_col_valid != 0 || sc_row_valid) fail("command on the port in reset");
      // The statistics pulse of the last port clock before a reset is lost with it.
      if (turnarounds > expect_turnarounds || expect_turnarounds > turnarounds + 1)
        fail("turnaround count off before reset");
      if (row_hits > expect_row_hits || expect_row_hits > row_hits + 2)
        fail("row hit count off before reset");
      expect_turnarounds = turnarounds;
      expect_row_hits = row_hits;
      clock_count <= 0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        rd_q[e].valid = 0;
        wr_q[e].valid = 0;
        rd_q[e].pend  = 0;
        wr_q[e].pend  = 0;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        last_act_row[b] = -1;
        row_used[b] = 0;
        opened_id[b] = -1;
      end
      mode_since = 0;
      mode_prev = 0;
      last_dir  = 0;
      hold_prev = 0;
      for (int id = 0; id < 2 * QUEUE_DEPTH; id++) begin
        id_col_at[id]   = -100;
        id_col_bank[id] = -1;
      end
      rq_hold_pos <= 0;
      drive_queues();
    end else begin
      clock_count <= clock_count + 1;

      // Port commands of the clock that ends here
      if (sc_write_mode != mode_prev) mode_since = clock_count;
      mode_prev = sc_write_mode;
      if (sc_row_valid && sc_row_cmd == RSD_CMD_ACT) begin
        last_act_row[sc_row_bank] = sc_row_row;
        row_used[sc_row_bank] = 0;
        note_act(sc_row_bank, sc_row_row);
      end
      if (sc_row_valid && sc_row_cmd == RSD_CMD_PRE) check_pre(sc_row_bank);
      if (sc_row_valid && sc_row_cmd == RSD_CMD_PREA) begin
        for (int b = 0; b < NUM_BANKS; b++) check_pre(b);
      end
      for (int s = 0; s < 2; s++) if (sc_col_valid[s]) take_grant(s);
      if (sc_col_valid != 0) begin
        if (sc_col_write[0] != last_dir) expect_turnarounds++;
        last_dir = sc_col_write[0];
      end
      if (sc_col_valid == 2'b11) pair_clocks++;
      begin
        int hit;
        hit = 0;
        for (int s = 0; s < 2; s++) begin
          if (sc_col_valid[s]) begin
            if (row_used[sc_col_bank[s*RSD_BANK_W+:RSD_BANK_W]]) hit++;
          end
        end
        for (int s = 0; s < 2; s++) begin
          if (sc_col_valid[s]) row_used[sc_col_bank[s*RSD_BANK_W+:RSD_BANK_W]] = 1;
        end
        expect_row_hits += hit;
      end
      if (sc_stat_turnaround) turnarounds++;
      row_hits += $countones(sc_stat_row_hit);
      hold_prev = rq_hold_pos;

      // Retire and allocate
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (rd_q[e].valid && rd_q[e].pend == 0) begin
          if (rd_q[e].free_at < 0) rd_q[e].free_at = clock_count + $urandom_range(1, 4);
          else if (clock_count >= rd_q[e].free_at) rd_q[e].valid = 0;
        end
        if (wr_q[e].valid && wr_q[e].pend == 0) wr_q[e].valid = 0;
        if (rd_q[e].valid && clock_count - rd_q[e].alloc_at > watchdog)
          fail($sformatf("read entry %0d waited past %0d clocks", e, watchdog));
        if (wr_q[e].valid && clock_count - wr_q[e].alloc_at > watchdog)
          fail($sformatf("write entry %0d waited past %0d clocks", e, watchdog));
      end
      if (traffic_on && rmw_rounds != 0) begin
        rmw_order_step();
      end else if (traffic_on && gap_max != 0) begin
        if (clock_count >= next_request_at && (request_limit == 0 || allocated < request_limit)) begin
          bit is_write;
          is_write = $urandom_range(0, 1);
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (is_write && !wr_q[e].valid) begin
              add_write(e);
              next_request_at = clock_count + $urandom_range(0, gap_max);
              break;
            end
            if (!is_write && !rd_q[e].valid) begin
              rd_q[e] = new_entry(0);
              next_request_at = clock_count + $urandom_range(0, gap_max);
              break;
            end
          end
        end
      end else if (traffic_on) begin
        if ($urandom_range(0, 99) < write_percent) begin
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (!wr_q[e].valid) begin
              add_write(e);
              break;
            end
          end
        end
        if ($urandom_range(0, 99) < read_percent) begin
          for (int e = 0; e < QUEUE_DEPTH; e++) begin
            if (!rd_q[e].valid) begin
              rd_q[e] = new_entry(0);
              break;
            end
          end
        end
      end
      rq_hold_pos <= ($urandom_range(0, 99) < hold_percent) ? COLS'(1 << $urandom_range(0, 3)) : 0;
      drive_queues();
    end
  end

  // Longest window extension, for the log only
  int max_extend;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.extend_count_q) > max_extend) max_extend = int'(u_dut.extend_count_q);
  end

  // OPTIONAL COMMAND TRACE
  longint trace_from;
  initial if (!$value$plusargs("trace=%d", trace_from)) trace_from = -1;

  always @(posedge clk) begin
    if (rst_n && trace_from >= 0 && clock_count >= trace_from && clock_count < trace_from + 200) begin
      $display(
          "%0d mode=%0d row=%0d/%0d/b%0d col=%b/w%b/b%0d,%0d/e%0d,%0d/p%0d,%0d rdv=%0d wrv=%0d",
          clock_count, sc_write_mode, sc_row_valid, sc_row_cmd, sc_row_bank, sc_col_valid,
          sc_col_write, sc_col_bank[5:0], sc_col_bank[11:6], sc_col_entry[ENTRY_W-1:0],
          sc_col_entry[2*ENTRY_W-1:ENTRY_W], sc_col_pos[1:0], sc_col_pos[3:2],
          $countones(rq_rd_pend), $countones(rq_wr_pend));
    end
  end

  // REFRESH REQUEST MODEL
  // A REFpb request waits for its bank to close and turns into a PRE when an ACT got in first.
  // One request in ten is an all-bank refresh, PREA then REFab.
  logic [RSD_ROW_CMD_W-1:0] ref_cmd_prev;
  logic [RSD_BANK_W-1:0] ref_bank_prev;
  longint ref_since;
  longint ref_done;
  longint ref_next_at;
  bit forced_due;  // a forced request was legal and not acked in the last clock
  longint forced_beside_act;  // forced PRE or REFpb taken while an urgent entry needs an ACT

  function automatic bit ref_legal();
    case (ref_req_cmd)
      RSD_CMD_PRE: return bk_pre_ok[ref_req_bank];
      RSD_CMD_REFPB: return bk_refpb_ok[ref_req_bank];
      RSD_CMD_PREA: return bk_prea_ok;
      RSD_CMD_REFAB: return bk_refab_ok;
      default: return 0;
    endcase
  endfunction

  // An urgent entry of the queue model waits for an ACT to a closed bank other than the one given.
  function automatic bit urgent_act_waits(int bank);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (rd_q[e].valid && rd_q[e].pend != 0 && clock_count - rd_q[e].alloc_at >= urgent_age &&
          rd_q[e].bank != bank && !bk_open[rd_q[e].bank])
        return 1;
      if (wr_q[e].valid && wr_q[e].pend != 0 && clock_count - wr_q[e].alloc_at >= urgent_age &&
          wr_q[e].bank != bank && !bk_open[wr_q[e].bank])
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_req_valid <= 0;
      ref_req_cmd <= RSD_CMD_REFPB;
      ref_req_bank <= 0;
      ref_req_forced <= 0;
      ref_next_at = 50;
      forced_due = 0;
    end else begin
      if (sc_ref_ack) begin
        if (!sc_row_valid || sc_row_cmd != ref_cmd_prev || sc_row_bank != ref_bank_prev)
          fail("refresh ack without its command");
      end
      if (forced_due && !sc_ref_ack)
        fail($sformatf("forced %0d to bank %0d not taken in the first clock it was legal",
                       ref_cmd_prev, ref_bank_prev));
      forced_due = ref_req_valid && ref_req_forced && !sc_ref_ack && ref_legal();
      if (forced_due && (ref_req_cmd == RSD_CMD_PRE || ref_req_cmd == RSD_CMD_REFPB) &&
          urgent_act_waits(ref_req_bank))
        forced_beside_act++;
      ref_cmd_prev  = ref_req_cmd;
      ref_bank_prev = ref_req_bank;
      if (ref_req_valid && sc_ref_ack) begin
        if (ref_req_cmd == RSD_CMD_PRE) begin
          ref_req_cmd <= RSD_CMD_REFPB;
          ref_cmd_prev = RSD_CMD_REFPB;
        end else if (ref_req_cmd == RSD_CMD_PREA) begin
          ref_req_cmd <= RSD_CMD_REFAB;
          ref_cmd_prev = RSD_CMD_REFAB;
        end else begin
          ref_req_valid <= 0;
          ref_done++;
          ref_next_at = clock_count + ref_interval;
          if (ref_burst != 0 && ref_done % ref_burst == 0) ref_next_at = clock_count + ref_pause;
        end
      end else if (ref_req_valid) begin
        // A request turns forced after a while, as refresh debt would make it.
        if (clock_count - ref_since > 4000) fail("refresh request starved");
        if (clock_count - ref_since > 400) ref_req_forced <= 1;
        if (ref_req_cmd == RSD_CMD_REFPB && bk_open[ref_req_bank]) begin
          ref_req_cmd <= RSD_CMD_PRE;
          ref_cmd_prev = RSD_CMD_PRE;
        end else if (ref_req_cmd == RSD_CMD_PRE && !bk_open[ref_req_bank]) begin
          ref_req_cmd <= RSD_CMD_REFPB;
          ref_cmd_prev = RSD_CMD_REFPB;
        end
      end else if (ref_interval != 0 && clock_count >= ref_next_at) begin
        int b;
        b = sequential ? $urandom_range(0, 3) << RSD_BA_W : pick_bank();
        ref_req_valid <= 1;
        ref_req_bank  <= RSD_BANK_W'(b);
        if ($urandom_range(0, 9) == 0) ref_req_cmd <= RSD_CMD_PREA;
        else ref_req_cmd <= bk_open[b] ? RSD_CMD_PRE : RSD_CMD_REFPB;
        ref_req_forced <= $urandom_range(0, 99) < forced_percent;
        ref_since = clock_count;
      end
    end
  end

  // CHANNEL STOP MODEL
  // A stop closes every bank with PREA and writes one mode register, as an update would.
  int stop_phase;
  longint stop_at;
  longint stops_done;
  logic init_stop_prev;
  logic [RSD_ROW_CMD_W-1:0] init_cmd_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_stop <= 0;
      init_req_valid <= 0;
      init_req_cmd <= RSD_CMD_PREA;
      init_req_mr <= 0;
      init_req_value <= 0;
      stop_phase = 0;
      stop_at = 2000;
      init_stop_prev = 0;
    end else begin
      if (init_stop_prev && (sc_col_valid != 0)) fail("column command during a channel stop");
      if (init_stop_prev && sc_row_valid && !sc_ref_ack && !sc_init_ack)
        fail("queue row command during a channel stop");
      if (sc_init_ack && (!sc_row_valid || sc_row_cmd != init_cmd_prev))
        fail("init ack without its command");
      if (sc_init_ack && sc_row_cmd == RSD_CMD_MRS && (sc_row_mr != 4'd3 || sc_row_value != 8'h5a))
        fail("mode register fields lost");
      init_stop_prev = init_stop;
      init_cmd_prev  = init_req_cmd;
      case (stop_phase)
        0: begin
          if (stop_interval != 0 && clock_count >= stop_at) begin
            init_stop <= 1;
            stop_phase = 1;
            stop_at = clock_count + 8;
          end
        end
        1: begin
          if (clock_count >= stop_at) begin
            init_req_valid <= 1;
            init_req_cmd   <= RSD_CMD_PREA;
            init_cmd_prev = RSD_CMD_PREA;
            stop_phase = 2;
            stop_at = clock_count;
          end
        end
        2: begin
          if (sc_init_ack) begin
            init_req_cmd <= RSD_CMD_MRS;
            init_req_mr <= 4'd3;
            init_req_value <= 8'h5a;
            stop_phase = 3;
          end else if (clock_count - stop_at > 2000) fail("PREA request starved");
        end
        3: begin
          if (sc_init_ack) begin
            init_req_valid <= 0;
            stop_phase = 4;
            stop_at = clock_count + $urandom_range(5, 40);
          end else if (clock_count - stop_at > 2000) fail("MRS request starved");
        end
        default: begin
          if (clock_count >= stop_at) begin
            init_stop <= 0;
            stop_phase = 0;
            stops_done++;
            stop_at = clock_count + stop_interval + $urandom_range(0, stop_interval);
          end
        end
      endcase
    end
  end

  // TEST SEQUENCE
  task automatic set_defaults();
    run_clocks = 20000;
    drain_clocks = 6000;
    bank_span = NUM_BANKS;
    rows_per_bank = 4;
    read_percent = 60;
    write_percent = 30;
    partial_percent = 10;
    block_percent = 10;
    rmw_percent = 50;
    hold_percent = 2;
    urgent_age = 600;
    watchdog = 5000;
    ref_interval = 0;
    ref_burst = 0;
    ref_pause = 0;
    forced_percent = 0;
    stop_interval = 0;
    policy = RSD_POLICY_CLOSED;
    wr_high = 24 * QUEUE_DEPTH / 32;
    wr_low = 8 * QUEUE_DEPTH / 32;
    idle_close = 0;
    full_chunks = 0;
    reset_period = 0;
    sequential = 0;
    hot_row = 0;
    lone_percent = 0;
    stream_count = 0;
    min_columns = 0.0;
    t_ras = RSD_TRAS_SL;
    t_ras_ps = RSD_TRAS_PS;
    min_forced_beside_act = 0;
    t_rcd = RSD_TRCD_SL;
    two_rows = 0;
    gap_max = 0;
    request_limit = 0;
    rcd_sweep = {};
    min_late_acts = 0;
    rmw_rounds = 0;
  endtask

  task automatic configure();
    case (test_name)
      "closed_random": ;
      "closed_hot": begin
        bank_span = 3;
        rows_per_bank = 3;
        urgent_age = 200;
        block_percent = 20;
      end
      "closed_refresh": begin
        bank_span = 16;
        ref_interval = 40;
        forced_percent = 30;
        stop_interval = 1500;
      end
      "closed_writes": begin
        read_percent = 20;
        write_percent = 70;
        partial_percent = 30;
      end
      "open_random": begin
        policy = RSD_POLICY_OPEN;
        idle_close = 40;
      end
      "open_refresh": begin
        policy = RSD_POLICY_OPEN;
        bank_span = 16;
        idle_close = 0;
        ref_interval = 40;
        forced_percent = 30;
        stop_interval = 1500;
      end
      "adaptive_random": begin
        policy = RSD_POLICY_ADAPTIVE;
        idle_close = 20;
      end
      "adaptive_hot": begin
        policy = RSD_POLICY_ADAPTIVE;
        idle_close = 20;
        bank_span = 3;
        rows_per_bank = 3;
        urgent_age = 200;
        block_percent = 20;
      end
      "adaptive_stream": begin
        policy = RSD_POLICY_ADAPTIVE;
        idle_close = 20;
        read_percent = 100;
        write_percent = 0;
        sequential = 1;
        full_chunks = 1;
        block_percent = 0;
        rmw_percent = 0;
        hold_percent = 0;
        // Two columns per clock less the pipeline refill after each chunk, which a
        // depth of 8 cannot hide.
        min_columns = (QUEUE_DEPTH >= 32) ? 1.8 : 1.4;
      end
      "open_stream_refresh": begin
        policy = RSD_POLICY_OPEN;
        read_percent = 100;
        write_percent = 0;
        sequential = 1;
        full_chunks = 1;
        block_percent = 0;
        rmw_percent = 0;
        ref_interval = 60;
        forced_percent = 100;
      end
      "reset_traffic": begin
        policy = RSD_POLICY_ADAPTIVE;
        idle_close = 20;
        ref_interval = 60;
        forced_percent = 20;
        stop_interval = 1500;
        reset_period = 6000;
      end
      "closed_blocked": begin
        full_chunks = 1;
        block_percent = 40;
        partial_percent = 30;
        hold_percent = 10;
      end
      "policy3_random": begin
        policy = 2'd3;
        block_percent = 30;
      end
      // Urgent reads keep hitting one row while a lone write or read waits for another row of the
      // bank. Every read turns urgent before it is served, so the lone entry must get its PRE
      // past younger urgent hits.
      "urgent_hits_write": begin
        policy = RSD_POLICY_OPEN;
        hot_row = 1;
        read_percent = 100;
        write_percent = 1;
        partial_percent = 30;
        full_chunks = 1;
        block_percent = 0;
        rmw_percent = 0;
        hold_percent = 0;
        urgent_age = QUEUE_DEPTH;
        watchdog = 3000;
      end
      "urgent_hits_read": begin
        policy = RSD_POLICY_OPEN;
        hot_row = 1;
        lone_percent = 1;
        read_percent = 100;
        write_percent = 0;
        full_chunks = 1;
        block_percent = 0;
        rmw_percent = 0;
        hold_percent = 0;
        urgent_age = QUEUE_DEPTH;
        watchdog = 3000;
      end
      // Bursts of eight forced refreshes of random banks, one burst per 4x tick, while every entry
      // turns urgent soon after it is queued and the closed policy makes each wait for an ACT.
      "forced_burst": begin
        bank_span = 16;
        urgent_age = 20;
        ref_interval = 2;
        ref_burst = 8;
        ref_pause = 390;
        forced_percent = 100;
        stop_interval = 1500;
        min_forced_beside_act = 100;
      end
      // Single-column reads and writes to two rows of one bank, every one urgent soon after it is
      // queued. tRCD is longer than a window, so a row opened late in a window keeps the mode past its
      // dwell until its column has gone, or the other direction precharges it before the column.
      "rcd_livelock", "rcd_sweep", "late_act": begin
        two_rows = 1;
        gap_max = 40;
        request_limit = 40;
        urgent_age = 20;
        policy = RSD_POLICY_OPEN;
        block_percent = 0;
        partial_percent = 0;
        rmw_percent = 0;
        hold_percent = 0;
        t_rcd = 80;
        watchdog = 30000;
        drain_clocks = 60000;
        run_clocks = 2000;
        if (test_name == "rcd_sweep") begin
          rcd_sweep = {70, 96, 150, 255, 256, 383, 450, 511};
          // Each seed also runs a value drawn from the range.
          rcd_sweep.push_back($urandom_range(70, 511));
        end
        // At the default timing more traffic and rows opened late in a window are needed.
        if (test_name == "late_act") begin
          t_rcd = RSD_TRCD_SL;
          request_limit = 0;
          gap_max = 6;
          run_clocks = 20000;
          drain_clocks = 6000;
          watchdog = 5000;
          min_late_acts = 20;
        end
      end
      // An urgent RMW read younger than an urgent read miss of its bank, with and without its column
      // waiting for that miss.
      "urgent_rmw_order": begin
        policy = RSD_POLICY_OPEN;
        rmw_rounds = 8;
        urgent_age = 0;
        block_percent = 0;
        hold_percent = 0;
        watchdog = 1000;
        run_clocks = 4000;
      end
      "adaptive_mixed": begin
        policy = RSD_POLICY_ADAPTIVE;
        idle_close = 20;
        read_percent = 40;
        write_percent = 20;
        rows_per_bank = 2;
        full_chunks = 1;
      end
      // With a tRAS shorter than the row-hit pipeline, no timer keeps a PRE from
      // following its ACT before the new row's hits reach the scheduler. Four rows
      // of two banks keep a miss waiting on every row that opens.
      "short_ras0", "short_ras1", "short_ras2": begin
        t_ras = test_name.substr(9, 9).atoi();
        t_ras_ps = longint'(t_ras) * RSD_SLOT_PS;
        policy = (t_ras == 0) ? RSD_POLICY_CLOSED :
            (t_ras == 1) ? RSD_POLICY_OPEN : RSD_POLICY_ADAPTIVE;
        idle_close = 20;
        bank_span = 2;
        rows_per_bank = 2;
        run_clocks = 8000;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  initial begin
    errors = 0;
    first_error = "";
    next_seq = 0;
    served_columns = 0;
    resets = 0;
    ref_done = 0;
    stops_done = 0;
    forced_beside_act = 0;
    late_acts = 0;
    rmw_round = 0;
    rmw_phase = 0;
    max_wait = 0;
    max_extend = 0;
    next_request_at = 0;
    expect_turnarounds = 0;
    expect_row_hits = 0;
    pair_clocks = 0;
    issued_reads = 0;
    issued_writes = 0;
    lone_reads = 0;
    allocated = 0;
    rmw_reads = 0;
    turnarounds = 0;
    row_hits = 0;
    traffic_on = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "closed_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_defaults();
    configure();
    if (rcd_sweep.size() == 0) rcd_sweep.push_back(t_rcd);
    foreach (rcd_sweep[run]) begin
      t_rcd = rcd_sweep[run];
      if (rcd_sweep.size() > 1) begin
        policy = RSD_POLICY_W'(run % 3);
        $display("%s: tRCD %0d slots, row policy %0d", test_name, t_rcd, policy);
      end
      rst_n = 1'b0;
      repeat (5) @(posedge clk);
      #1 rst_n = 1'b1;
      if (request_limit != 0) request_limit = int'(allocated) + 40;
      traffic_on = 1;
      for (int k = 1; (k <= run_clocks || (request_limit != 0 && allocated < request_limit)) &&
           k <= run_clocks + drain_clocks; k++) begin
        @(posedge clk);
        if (reset_period != 0 && k % reset_period == 0) begin
          #1 rst_n = 1'b0;
          repeat (3) @(posedge clk);
          #1 rst_n = 1'b1;
          resets++;
        end
      end
      traffic_on = 0;
      for (int k = 0; k < drain_clocks; k++) begin
        bit empty;
        @(posedge clk);
        empty = 1;
        for (int e = 0; e < QUEUE_DEPTH; e++) if (rd_q[e].valid || wr_q[e].valid) empty = 0;
        if (empty) break;
      end
      if (rcd_sweep.size() > 1) begin
        $display("%s: longest window extension %0d of %0d clocks", test_name, max_extend,
                 int'(u_dut.extend_limit_q));
        max_extend = 0;
      end
      if (errors != 0) break;
    end
    repeat (3) @(posedge clk);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (rd_q[e].valid) fail($sformatf("read entry %0d never served", e));
      if (wr_q[e].valid) fail($sformatf("write entry %0d never served", e));
    end
    if (ref_interval != 0 && ref_done == 0) fail("no refresh went out");
    if (rmw_round < rmw_rounds)
      fail($sformatf("%0d of %0d RMW order rounds done", rmw_round, rmw_rounds));
    if (late_acts < min_late_acts)
      fail($sformatf("%0d urgent ACTs late in a window, below %0d", late_acts, min_late_acts));
    if (forced_beside_act < min_forced_beside_act)
      fail($sformatf("%0d forced refreshes met a waiting urgent ACT, below %0d", forced_beside_act,
                     min_forced_beside_act));
    if (stop_interval != 0 && stops_done == 0) fail("no channel stop completed");
    if (served_columns == 0) fail("no column issued");
    if (reset_period != 0 && resets == 0) fail("no reset under traffic");
    if (turnarounds != expect_turnarounds)
      fail($sformatf(
           "%0d turnarounds counted, %0d seen on the port", turnarounds, expect_turnarounds));
    if (row_hits != expect_row_hits)
      fail($sformatf("%0d row hits counted, %0d seen on the port", row_hits, expect_row_hits));
    if (hot_row && issued_writes + lone_reads == 0) fail("no lone entry served");
    if (real'(served_columns) < min_columns * real'(run_clocks))
      fail($sformatf(
           "%0.2f columns per clock, below %0.2f",
           real'(served_columns) / real'(run_clocks),
           min_columns
           ));
    $display("%s: %0d chunks, %0d RMW reads, %0d reads, %0d writes, %0d paired clocks, %0d clocks",
             test_name, allocated, rmw_reads, issued_reads, issued_writes, pair_clocks, clock_count);
    $display("%s: %0d turnarounds, %0d row hits, %0d refreshes, %0d stops", test_name, turnarounds,
             row_hits, ref_done, stops_done);
    $display("%s: %0d forced refreshes beside a waiting urgent ACT, %0d urgent ACTs late in a window",
             test_name, forced_beside_act, late_acts);
    $display("%s: longest entry wait %0d clocks, longest window extension %0d of %0d clocks", test_name,
             max_wait, max_extend, int'(u_dut.extend_limit_q));
    if (u_timing.errors != 0) begin
      $display("FAIL %s: timing, %s", test_name, u_timing.first_error);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
