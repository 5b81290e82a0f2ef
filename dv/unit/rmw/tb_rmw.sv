module tb_rmw;

  parameter integer QUEUE_DEPTH = 8;

  localparam integer QD = QUEUE_DEPTH;
  localparam integer ENTRY_W = $clog2(QD);
  localparam integer CHUNKS = 3;  // few chunks, so writes often share one

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  longint cycle = 0;

  always #1250 clk = ~clk;

  logic [QD-1:0] rq_wr_part;
  logic [QD*QD-1:0] rq_wr_older;
  logic rq_rmw_ready;
  logic [ENTRY_W-1:0] rq_rmw_rentry;
  logic [QD-1:0] rq_rmw_done;
  wire rmw_alloc_valid;
  wire [ENTRY_W-1:0] rmw_alloc_wentry;
  wire rmw_copy_valid;
  wire [ENTRY_W-1:0] rmw_copy_rentry;
  wire [ENTRY_W-1:0] rmw_copy_wentry;
  wire rmw_busy;
  wire rmw_stat_start;

  rsd_rmw #(
      .QUEUE_DEPTH(QD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_wr_part(rq_wr_part),
      .rq_wr_older(rq_wr_older),
      .rmw_alloc_valid(rmw_alloc_valid),
      .rmw_alloc_wentry(rmw_alloc_wentry),
      .rq_rmw_ready(rq_rmw_ready),
      .rq_rmw_rentry(rq_rmw_rentry),
      .rq_rmw_done(rq_rmw_done),
      .rmw_copy_valid(rmw_copy_valid),
      .rmw_copy_rentry(rmw_copy_rentry),
      .rmw_copy_wentry(rmw_copy_wentry),
      .rmw_busy(rmw_busy),
      .rmw_stat_start(rmw_stat_start)
  );

  // ERRORS
  string label;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // RANDOM SOURCE
  int unsigned rng_state = 32'h2545_f491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // RQ MODEL
  // Writes drain in order per chunk once whole. An RMW read returns its
  // data only after every older write of its chunk has drained, which is
  // the order the RMW read takes from its write.
  bit w_valid[QD];
  bit w_part[QD];
  bit w_rmw[QD];
  longint w_age[QD];
  int w_chunk[QD];
  longint w_ready_at[QD];  // drain or fill time
  bit r_used[QD];
  int r_wentry[QD];
  bit r_done[QD];
  longint r_done_at[QD];
  longint arrivals = 0;
  int reserve;  // read entries the RMW reads may use
  int ready_percent;
  bit hold_ready;
  int rmw_started = 0;
  longint start_cycle[4];
  int rmw_copied = 0;

  function automatic void model_reset();
    for (int i = 0; i < QD; i++) begin
      w_valid[i] = 0;
      w_part[i]  = 0;
      w_rmw[i]   = 0;
      r_used[i]  = 0;
      r_done[i]  = 0;
    end
  endfunction

  function automatic bit older_same_chunk_pending(int w);
    for (int j = 0; j < QD; j++) begin
      if (j != w && w_valid[j] && w_chunk[j] == w_chunk[w] && w_age[j] < w_age[w]) return 1;
    end
    return 0;
  endfunction

  function automatic bit eligible(int w);
    return w_valid[w] && w_part[w] && !w_rmw[w];
  endfunction

  function automatic int reads_in_use();
    int n = 0;
    for (int r = 0; r < QD; r++) n += r_used[r];
    return n;
  endfunction

  function automatic int free_read();
    int start = int'(rnd() % QD);
    for (int k = 0; k < QD; k++) if (!r_used[(start+k)%QD]) return (start + k) % QD;
    return -1;
  endfunction

  function automatic void add_write(int w, int chunk, bit part);
    w_valid[w] = 1;
    w_part[w] = part;
    w_rmw[w] = 0;
    w_age[w] = arrivals++;
    w_chunk[w] = chunk;
    w_ready_at[w] = cycle + 2 + (rnd() % 6);
  endfunction

  // CHECKS ON THE DESIGN'S OUTPUTS OF THE CLOCK THAT ENDS
  function automatic void check_outputs();
    int w;
    int r;
    if (rmw_alloc_valid) begin
      w = int'(rmw_alloc_wentry);
      if (!eligible(w))
        fail($sformatf("allocation asked for write %0d, not an open partial write", w));
      for (int j = 0; j < QD; j++) begin
        if (eligible(j) && w_age[j] < w_age[w])
          fail($sformatf("allocation for write %0d while older partial write %0d waits", w, j));
      end
      if (rq_rmw_ready) begin
        r = int'(rq_rmw_rentry);
        if (r_used[r]) fail("bench handed out a used read entry");
        r_used[r] = 1;
        r_wentry[r] = w;
        r_done[r] = 0;
        r_done_at[r] = -1;
        w_rmw[w] = 1;
        rmw_started++;
        start_cycle[rmw_started%4] = cycle;
      end
    end
    if (rmw_stat_start !== (rmw_alloc_valid && rq_rmw_ready))
      fail("rmw_stat_start is not the handshake");
    if (rmw_copy_valid) begin
      r = int'(rmw_copy_rentry);
      w = int'(rmw_copy_wentry);
      if (!r_used[r] || !r_done[r])
        fail($sformatf("copy from read entry %0d that is not a done RMW read", r));
      else if (r_wentry[r] != w)
        fail($sformatf("copy of read %0d into write %0d, recorded for %0d", r, w, r_wentry[r]));
      else begin
        r_used[r] = 0;
        r_done[r] = 0;
        w_part[w] = 0;
        w_rmw[w] = 0;
        w_ready_at[w] = cycle + 1 + (rnd() % 4);
        rmw_copied++;
      end
    end
    if ((reads_in_use() > 0) && !rmw_busy) fail("rmw_busy low with an RMW in flight");
  endfunction

  // MODEL STEP
  function automatic void advance(bit arrive);
    int w;
    // RMW reads return once nothing older of their chunk is pending.
    for (int r = 0; r < QD; r++) begin
      if (r_used[r] && !r_done[r]) begin
        if (r_done_at[r] < 0 && !older_same_chunk_pending(r_wentry[r]))
          r_done_at[r] = cycle + 3 + (rnd() % 8);
        if (r_done_at[r] >= 0 && cycle >= r_done_at[r]) r_done[r] = 1;
      end
    end
    // Whole writes drain in chunk order.
    for (int i = 0; i < QD; i++) begin
      if (w_valid[i] && !w_part[i] && cycle >= w_ready_at[i] && !older_same_chunk_pending(i)) begin
        w_valid[i] = 0;
      end
    end
    if (arrive && chance(40)) begin
      w = int'(rnd() % QD);
      if (!w_valid[w]) add_write(w, int'(rnd() % CHUNKS), chance(60));
    end
  endfunction

  // Inputs of the design change only through nonblocking updates, so the
  // design samples the values of the clock that ends.
  logic [QD-1:0] next_part;
  logic [QD*QD-1:0] next_older;
  logic next_ready;
  logic [ENTRY_W-1:0] next_rentry;
  logic [QD-1:0] next_done;

  function automatic void drive();
    int r;
    for (int i = 0; i < QD; i++) begin
      next_part[i] = eligible(i);
      next_done[i] = r_used[i] && r_done[i];
      for (int j = 0; j < QD; j++) begin
        next_older[i*QD+j] = w_valid[i] && w_valid[j] && (w_age[j] < w_age[i]);
      end
    end
    r = free_read();
    next_ready = !hold_ready && (reads_in_use() < reserve) && (r >= 0) && chance(ready_percent);
    next_rentry = (r >= 0) ? ENTRY_W'(r) : '0;
  endfunction

  bit arrive_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      cycle = 0;
    end else begin
      cycle = cycle + 1;
      check_outputs();
      advance(arrive_on);
    end
    drive();
    rq_wr_part <= next_part;
    rq_wr_older <= next_older;
    rq_rmw_ready <= next_ready;
    rq_rmw_rentry <= next_rentry;
    rq_rmw_done <= next_done;
  end

  function automatic int open_writes();
    int n = 0;
    for (int i = 0; i < QD; i++) n += w_valid[i];
    return n;
  endfunction

  // Every write must drain within a bound once arrivals stop.
  task automatic drain(int limit);
    arrive_on  = 0;
    hold_ready = 0;
    for (int n = 0; n < limit && (open_writes() > 0 || reads_in_use() > 0); n++) @(negedge clk);
    if (open_writes() > 0 || reads_in_use() > 0) begin
      $display("HANG %s: writes or RMW reads left after %0d clocks", label, limit);
      fail($sformatf(
           "hang: %0d writes and %0d RMW reads left after %0d clocks",
           open_writes(),
           reads_in_use(),
           limit
           ));
    end
    repeat (3) @(negedge clk);
    if (rmw_busy) fail("rmw_busy high with nothing in flight");
  endtask

  // OLDEST FIRST
  // W1 (entry QD-2) is the oldest partial write of a chunk and W2, W3 at
  // lower entries are younger partial writes of the same chunk. Two
  // reserved entries only: taking W2 and W3 first leaves W1 without one,
  // and W2's read waits on W1 for ever.
  task automatic test_oldest_first();
    reserve = 2;
    ready_percent = 100;
    hold_ready = 1;
    arrive_on = 0;
    @(negedge clk);
    add_write(QD - 2, 0, 1);
    @(negedge clk);
    add_write(0, 0, 1);
    add_write(1, 0, 1);
    repeat (6) @(negedge clk);
    hold_ready = 0;
    drain(400);
    if (rmw_started != 3 || rmw_copied != 3) begin
      fail($sformatf("%0d RMWs started and %0d copied, expected 3", rmw_started, rmw_copied));
    end else if (start_cycle[2] != start_cycle[1] + 1) begin
      // Two waiting partial writes and two free entries take one clock each.
      fail($sformatf("two allocations took %0d clocks", start_cycle[2] - start_cycle[1] + 1));
    end
  endtask

  // RANDOM
  task automatic test_random(int clocks, int reset_every);
    reserve = 1 + int'(rnd() % 2);
    ready_percent = 70;
    hold_ready = 0;
    arrive_on = 1;
    for (int n = 1; n <= clocks; n++) begin
      if (n % 1000 == 0) begin
        reserve = 1 + int'(rnd() % 3);
        ready_percent = 30 + int'(rnd() % 71);
      end
      if (reset_every > 0 && n % reset_every == 0) begin
        rst_n = 0;
        @(negedge clk);
        rst_n = 1;
      end
      @(negedge clk);
    end
    drain(2000);
    if (rmw_copied < 100) fail($sformatf("only %0d RMWs copied", rmw_copied));
  endtask

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h2545_f491 ^ seed;
    label = $sformatf("%s_%0d", test_name, QD);
    reserve = 2;
    ready_percent = 100;
    hold_ready = 0;
    arrive_on = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    case (test_name)
      "oldest_first": test_oldest_first();
      "random": test_random(20000, 0);
      "random_reset": test_random(20000, 3001);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("INFO %s: %0d RMWs started, %0d copied", label, rmw_started, rmw_copied);
    if (errors == 0) begin
      $display("PASS %s", label);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1);
    end
  end

endmodule
