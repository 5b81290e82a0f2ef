`timescale 1ps / 1ps

module rsd_tests #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32
) ();

  import rsd_tb_pkg::*;
  import rsd_model_pkg::*;

  localparam int FIXED = 0;
  localparam int INCR = 1;
  localparam int WRAP = 2;
  localparam int NUM_SIDS = NUM_BANKS / 16;
  localparam int PEAK_BEATS_PER_CLOCK = 1;  // 128 bytes per clock is 51.2 GB/s

  // BURST SHAPES
  typedef struct {
    logic [31:0] addr;
    int len;
    int size;
    int burst;
  } shape_t;

  // HELPERS
  task automatic clocks(input int n);
    repeat (n) @(posedge tb_top.clk);
  endtask

  // Software starts initialization a few clocks after reset. The first_cycle
  // test covers an access in the first clock.
  task automatic start();
    tb_top.reset_for(8);
    clocks(16);
    tb_top.init_controller();
  endtask

  // Wait until every queued request has completed and the model has nothing outstanding.
  task automatic wait_idle(input int timeout = 200000);
    int waited;
    waited = 0;
    while ((tb_top.u_axi.pending() > 0 || rsd_model_reads_outstanding() > 0 || rsd_model_writes_outstanding() > 0)
           && waited < timeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    if (waited >= timeout)
      fail("tests", $sformatf("not idle after %0d clocks: %0d queued, %0d reads and %0d writes outstanding", timeout,
                              tb_top.u_axi.pending(), rsd_model_reads_outstanding(),
                              rsd_model_writes_outstanding()));
  endtask

  task automatic wait_writes(input longint unsigned count, input int timeout = 100000);
    int waited = 0;
    while (tb_top.u_axi.b_count < count && waited < timeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    if (waited >= timeout) fail("tests", $sformatf("B count %0d did not reach %0d", tb_top.u_axi.b_count, count));
  endtask

  task automatic wait_reads(input longint unsigned count, input int timeout = 100000);
    int waited = 0;
    while (tb_top.u_axi.r_last_count < count && waited < timeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    if (waited >= timeout)
      fail("tests", $sformatf("read count %0d did not reach %0d", tb_top.u_axi.r_last_count, count));
  endtask

  function automatic logic [31:0] mapped_base(input int sid);
    return 32'(sid) << 30;
  endfunction

  // Random legal burst inside [base, base + span), span a multiple of 4 KB.
  // With whole set, a write covers whole 32-byte columns.
  function automatic shape_t random_shape(input logic [31:0] base, input int span, input int max_len,
                                          input bit whole);
    shape_t s;
    int n, total, page, offset, kind;
    kind = $urandom_range(9);
    s.burst = (kind < 2) ? FIXED : (kind < 4) ? WRAP : INCR;
    page = $urandom_range(span / 4096 - 1);
    if (whole) begin
      if (s.burst == FIXED) s.size = $urandom_range(7, 5);
      else if (s.burst == WRAP) s.size = $urandom_range(7, 1);
      else s.size = $urandom_range(7);
    end else begin
      s.size = $urandom_range(7);
    end
    n = 1 << s.size;
    case (s.burst)
      FIXED: begin
        s.len = $urandom_range(max_len < 15 ? max_len : 15);
        offset = $urandom_range(4096 - n);
        if (whole) offset = offset & ~31;
        else if ($urandom_range(1)) offset = offset & ~(n - 1);
      end
      WRAP: begin
        do s.len = (2 << $urandom_range(3)) - 1; while (whole && n * (s.len + 1) < 32);
        offset = $urandom_range(4096 - 1) & ~(n - 1);
      end
      default: begin
        s.len = $urandom_range(max_len);
        if (n * (s.len + 1) > 4096) s.len = 4096 / n - 1;
        if (whole && n < 32) begin
          total = ((n * (s.len + 1) + 31) / 32) * 32;
          s.len = total / n - 1;
          offset = $urandom_range((4096 - total) / 32) * 32;
        end else begin
          total = n * (s.len + 1);
          offset = $urandom_range((4096 - total) / n) * n;
          if (!whole && $urandom_range(3) == 0) offset += $urandom_range(n - 1);
        end
      end
    endcase
    s.addr = base + page * 4096 + offset;
    return s;
  endfunction

  function automatic shape_t random_read_shape(input logic [31:0] base, input int span, input int max_len);
    return random_shape(base, span, max_len, 1'b0);
  endfunction

  task automatic issue_write(input int id, input shape_t s, input bit partial = 0, input int strobe_pct = 100);
    tb_top.u_axi.random_write(id, s.addr, s.len, s.size, s.burst, partial, strobe_pct);
  endtask

  task automatic issue_read(input int id, input shape_t s);
    tb_top.u_axi.read(id, s.addr, s.len, s.size, s.burst);
  endtask

  function automatic shape_t chunk(input logic [31:0] addr);
    shape_t s;
    s.addr = addr;
    s.len = 0;
    s.size = 7;
    s.burst = INCR;
    return s;
  endfunction

  // One 32-byte column write or read, as a single beat of size 32.
  function automatic shape_t column(input logic [31:0] chunk_addr, input int position);
    shape_t s;
    s.addr = chunk_addr + position * 32;
    s.len = 0;
    s.size = 5;
    s.burst = INCR;
    return s;
  endfunction

  task automatic require_checked(input longint minimum);
    if (rsd_model_checked_bytes() < minimum)
      fail("tests", $sformatf("only %0d read bytes checked, expected at least %0d", rsd_model_checked_bytes(),
                              minimum));
    else
      note("tests", $sformatf("%0d read bytes checked, %0d with a free order", rsd_model_checked_bytes(),
                              rsd_model_free_order_bytes()));
  endtask

  // SMOKE
  task automatic test_smoke();
    logic [31:0] address = 32'h0001_2300 & ~32'h7f;
    start();
    issue_write(1, chunk(address));
    wait_writes(1);
    issue_read(1, chunk(address));
    issue_read(1, chunk(address + 32'h0010_0000));
    wait_reads(2);
    wait_idle();
    require_checked(256);
  endtask

  // BURSTS
  // Every type and size with whole-column strobes; each write is read back
  // after its B with the same shape and with a random shape over its page.
  task automatic test_bursts();
    shape_t s;
    logic [31:0] base;
    int lengths[$];
    longint unsigned writes = 0, reads = 0;
    start();
    tb_top.u_axi.r_ready_pct = 70;
    tb_top.u_axi.b_ready_pct = 70;
    for (int burst = FIXED; burst <= WRAP; burst++) begin
      for (int size = 0; size <= 7; size++) begin
        lengths.delete();
        if (burst == FIXED) lengths = '{0, 1, 3, 15};
        else if (burst == WRAP) lengths = '{1, 3, 7, 15};
        else lengths = '{0, 1, 2, 7, 15, (size < 4) ? 255 : 4096 / (1 << size) - 1, $urandom_range(255)};
        foreach (lengths[i]) begin
          int n = 1 << size;
          s.burst = burst;
          s.size = size;
          s.len = lengths[i];
          if (burst == INCR && n * (s.len + 1) > 4096) s.len = 4096 / n - 1;
          base = mapped_base($urandom_range(NUM_SIDS - 1)) + ($urandom_range(255) << 12);
          if (burst == INCR && s.len == 4096 / n - 1) s.addr = base;
          else if (burst == WRAP) s.addr = base + ($urandom_range(4095) & ~(n - 1));
          else s.addr = base + ($urandom_range(4096 - n * (s.len + 1)) & ~(n - 1));

          // Writes go only where they cover whole columns.
          if (burst == INCR && n < 32) s.addr = s.addr & ~32'd31;
          if (burst == FIXED ? (n >= 32 && s.addr % 32 == 0) :
              burst == WRAP ? (n * (s.len + 1) >= 32) :
              (s.addr % 32 == 0 && (n >= 32 || (n * (s.len + 1)) % 32 == 0))) begin
            tb_top.u_axi.random_write($urandom_range(255), s.addr, s.len, s.size, s.burst, 0, 75);
            writes++;
            wait_writes(writes);
          end
          issue_read($urandom_range(255), s);
          issue_read($urandom_range(255), random_read_shape(base, 4096, 255));
          reads += 2;
          if (burst == INCR && size < 7) begin
            s.addr = base + $urandom_range(4096 - n * (s.len + 1));
            issue_read($urandom_range(255), s);
            reads++;
          end
          wait_reads(reads);
        end
      end
    end
    wait_idle();
    note("tests", $sformatf("%0d writes and %0d reads", writes, reads));
    require_checked(100000);
  endtask

  // PARTIAL
  // Byte strobes that leave columns partial, including narrow FIXED writes.
  task automatic test_partial();
    shape_t s;
    logic [31:0] base;
    start();
    tb_top.u_axi.r_ready_pct = 80;
    tb_top.u_axi.b_ready_pct = 80;
    base = mapped_base(0) + 32'h0004_0000;
    for (int i = 0; i < 600; i++) begin
      s = random_shape(base, 16384, 16, 1'b0);
      if ($urandom_range(2) == 0) issue_read($urandom_range(15), random_read_shape(base, 16384, 8));
      else issue_write($urandom_range(15), s, 1'b1, $urandom_range(90, 10));
      if ($urandom_range(7) == 0) wait_idle();
    end
    wait_idle();
    for (int page = 0; page < 4; page++) begin
      issue_read(3, '{addr: base + page * 4096, len: 31, size: 7, burst: INCR});
    end
    wait_idle();
    require_checked(20000);
  endtask

  // RANDOM
  task automatic random_traffic(input int count, input logic [31:0] base, input int span, input int max_len,
                                input int read_pct, input int ids);
    for (int i = 0; i < count; i++) begin
      int id = $urandom_range(ids - 1);
      if ($urandom_range(99) < read_pct) issue_read(id, random_read_shape(base, span, max_len));
      else issue_write(id, random_shape(base, span, max_len, 1'b1), 1'b0, $urandom_range(100, 50));
      while (tb_top.u_axi.pending() > 64) @(posedge tb_top.clk);
    end
  endtask

  task automatic test_random();
    start();
    tb_top.u_axi.r_ready_pct = 60;
    tb_top.u_axi.b_ready_pct = 60;
    tb_top.u_axi.aw_idle_pct = 20;
    tb_top.u_axi.ar_idle_pct = 20;
    tb_top.u_axi.w_idle_pct = 10;
    for (int phase = 0; phase < 4; phase++) begin
      int sid = $urandom_range(NUM_SIDS - 1);
      tb_top.u_axi.w_before_aw = phase[0];
      random_traffic(1500, mapped_base(sid) + (phase << 20), 65536, phase == 3 ? 63 : 7, 55, 256);
      tb_top.u_axi.r_ready_pct = 60 + 13 * phase;
      tb_top.u_axi.b_ready_pct = 100 - 13 * phase;
    end
    wait_idle();
    require_checked(500000);
  endtask

  // DECERR
  // Unmapped stack IDs, mixed with good traffic of the same IDs.
  task automatic test_decerr();
    logic [31:0] good, bad, data;
    logic irq_want;
    bit slverr;
    int bad_sid;
    start();
    tb_top.u_axi.r_ready_pct = 70;
    tb_top.u_axi.b_ready_pct = 70;
    for (int i = 0; i < 800; i++) begin
      int id = $urandom_range(7);
      good = mapped_base($urandom_range(NUM_SIDS - 1)) + ($urandom_range(15) << 12);
      bad_sid = $urandom_range(3, NUM_SIDS);
      bad = (32'(bad_sid) << 30) | (good & 32'h3fff_ffff);
      case ($urandom_range(3))
        0: issue_read(id, random_read_shape(good & ~32'hfff, 4096, 15));
        1: issue_write(id, random_shape(good & ~32'hfff, 4096, 15, 1'b1));
        2: issue_read(id, random_read_shape(bad & ~32'hfff, 4096, 15));
        default: issue_write(id, random_shape(bad & ~32'hfff, 4096, 15, 1'b1));
      endcase
      while (tb_top.u_axi.pending() > 32) @(posedge tb_top.clk);
    end
    wait_idle();

    // Sticky decode error, its address, irq, and the W1C clear.
    tb_top.u_apb.apb_read(tb_top.REG_ERROR, data, slverr);
    if (slverr || !data[tb_top.ERROR_DECODE]) fail("tests", $sformatf("ERROR %08x after decode errors", data));
    if (!tb_top.irq) fail("tests", "irq low with a decode error enabled");
    tb_top.u_apb.apb_read(tb_top.REG_DECODE_ADDR, data, slverr);
    if (slverr || data[31:30] < NUM_SIDS) fail("tests", $sformatf("DECODE_ADDR %08x is a mapped address", data));
    tb_top.u_apb.apb_write(tb_top.REG_ERROR, 32'd1 << tb_top.ERROR_DECODE, 4'hf, slverr);
    tb_top.u_apb.apb_read(tb_top.REG_ERROR, data, slverr);
    if (data[tb_top.ERROR_DECODE]) fail("tests", "ERROR.DECODE not cleared by writing one");
    clocks(2);
    @(negedge tb_top.clk);
    irq_want = irq_expected(32'h0, 32'h1f);
    if (irq_want !== 1'bx && tb_top.irq !== irq_want)
      fail("tests", $sformatf("irq %b after the error was cleared, expected %b", tb_top.irq, irq_want));
    require_checked(10000);
  endtask

  // RAW ORDER
  // After a B, reads from the same and other IDs must see the write.
  task automatic test_raw_order();
    logic [31:0] address;
    longint unsigned writes = 0, reads = 0;
    start();
    for (int i = 0; i < 400; i++) begin
      int writer = $urandom_range(15);
      address = mapped_base($urandom_range(NUM_SIDS - 1)) + ($urandom_range(63) << 7);
      if ($urandom_range(1)) issue_write(writer, chunk(address));
      else issue_write(writer, column(address, $urandom_range(3)));
      writes++;
      if ($urandom_range(3) == 0) begin
        // Read before the B: either value is accepted.
        issue_read($urandom_range(15), chunk(address));
        reads++;
      end
      wait_writes(writes);
      issue_read(writer, chunk(address));
      issue_read((writer + 1 + $urandom_range(14)) % 16, chunk(address));
      issue_read($urandom_range(15), column(address, $urandom_range(3)));
      reads += 3;
      if ($urandom_range(1)) wait_reads(reads);
    end
    wait_idle();
    require_checked(100000);
  endtask

  // OUTSTANDING
  task automatic test_outstanding();
    start();
    tb_top.u_axi.hold_r = 1;
    tb_top.u_axi.hold_b = 1;
    for (int i = 0; i <= 128; i++) issue_read(i % 16, chunk(mapped_base(0) + i * 128));
    for (int i = 0; i <= 64; i++) issue_write(16 + i % 16, chunk(mapped_base(0) + 32'h0010_0000 + i * 128));
    clocks(3000);
    if (tb_top.u_axi.ar_count != 128)
      fail("tests", $sformatf("%0d reads accepted with R held, expected 128", tb_top.u_axi.ar_count));
    if (tb_top.u_axi.aw_count != 64)
      fail("tests", $sformatf("%0d writes accepted with B held, expected 64", tb_top.u_axi.aw_count));
    note("tests", $sformatf("reads accepted %0d, writes accepted %0d", tb_top.u_axi.ar_count, tb_top.u_axi.aw_count));

    // One R beat completes a read, so the 129th AR may then be taken.
    tb_top.u_axi.hold_r = 0;
    tb_top.u_axi.r_ready_pct = 100;
    while (tb_top.u_axi.r_last_count == 0) begin
      if (tb_top.u_axi.ar_count > 128) fail("tests", "129th AR accepted before any read completed");
      @(posedge tb_top.clk);
      #1;
    end
    tb_top.u_axi.hold_r = 1;
    clocks(200);
    if (tb_top.u_axi.ar_count != 129) fail("tests", "129th AR not accepted after a read completed");

    tb_top.u_axi.hold_b = 0;
    while (tb_top.u_axi.b_count == 0) begin
      if (tb_top.u_axi.aw_count > 64) fail("tests", "65th AW accepted before any B");
      @(posedge tb_top.clk);
      #1;
    end
    tb_top.u_axi.hold_b = 1;
    clocks(200);
    if (tb_top.u_axi.aw_count != 65) fail("tests", "65th AW not accepted after a B");
    tb_top.u_axi.hold_r = 0;
    tb_top.u_axi.hold_b = 0;
    wait_idle();
    require_checked(129 * 128);
  endtask

  // RESET IN MID TRAFFIC
  task automatic test_reset_mid();
    logic [31:0] base;
    start();
    base = mapped_base(0) + 32'h0020_0000;
    tb_top.u_axi.r_ready_pct = 70;
    tb_top.u_axi.b_ready_pct = 70;

    // Settled data that must survive the reset.
    for (int i = 0; i < 32; i++) issue_write(i, chunk(base + 32'h8000 + i * 128));
    wait_idle();
    clocks(21000);

    fork
      random_traffic(2000, base, 32768, 15, 50, 64);
      begin
        clocks(1500 + $urandom_range(1000));
        tb_top.reset_now(10);
      end
    join_any
    disable fork;
    tb_top.u_axi.flush();
    clocks(16);
    tb_top.init_controller();

    // Old contents, then fresh traffic over the same bytes.
    for (int i = 0; i < 32; i++) issue_read(i, chunk(base + 32'h8000 + i * 128));
    for (int page = 0; page < 8; page++) issue_read(page, '{addr: base + page * 4096, len: 31, size: 7, burst: INCR});
    wait_idle();
    random_traffic(1500, base, 32768, 15, 50, 64);
    wait_idle();
    require_checked(100000);
  endtask

  // ACCESS IN THE FIRST CLOCK AFTER RESET
  task automatic test_first_cycle();
    logic [31:0] data, expected;
    bit slverr;
    tb_top.rst_n = 1'b0;
    clocks(8);
    issue_read(5, chunk(mapped_base(0) + 32'h1000));
    issue_write(6, chunk(mapped_base(0) + 32'h1000));
    @(negedge tb_top.clk);
    tb_top.rst_n = 1'b1;

    // APB in the first clock after reset, AXI valid held from the first clock.
    tb_top.u_apb.apb_write(tb_top.REG_ERROR_ENABLE, 32'h5, 4'hf, slverr);
    if (slverr) fail("tests", "PSLVERR on an APB write in the first clock after reset");
    tb_top.u_apb.apb_read(tb_top.REG_ERROR_ENABLE, data, slverr);
    if (slverr || data != 32'h5)
      fail("tests", $sformatf("ERROR_ENABLE reads %08x after writing 5 in the first clock after reset", data));
    tb_top.u_apb.apb_write(tb_top.REG_ERROR_ENABLE, 32'hf, 4'hf, slverr);
    tb_top.u_apb.apb_read(tb_top.REG_CONFIG, data, slverr);
    expected = (32'd15 << 20) | (32'd8 << 16) | (32'(QUEUE_DEPTH) << 8) | 32'(NUM_BANKS);
    if (slverr || data != expected)
      fail("tests", $sformatf("first APB read after reset: CONFIG %08x slverr %0d, expected %08x", data, slverr,
                              expected));
    tb_top.u_apb.apb_read(tb_top.REG_CTRL, data, slverr);
    if (slverr || data != tb_top.CTRL_RESET) fail("tests", $sformatf("CTRL %08x after reset", data));
    tb_top.u_apb.apb_read(tb_top.REG_STATUS, data, slverr);
    if (slverr || data[tb_top.STATUS_READY]) fail("tests", "READY set before INIT_START");
    clocks(200);
    if (tb_top.u_axi.ar_count != 0 || tb_top.u_axi.aw_count != 0)
      fail("tests", "AXI transfer accepted before INIT_START");
    tb_top.init_controller();
    wait_idle();

    // INIT_START itself in the first clock after a second reset.
    tb_top.rst_n = 1'b0;
    clocks(8);
    issue_read(5, chunk(mapped_base(0) + 32'h2000));
    @(negedge tb_top.clk);
    tb_top.rst_n = 1'b1;
    tb_top.init_controller();
    wait_idle();
    require_checked(256);
  endtask

  // EMPTY COLUMN SLOTS BY CAUSE
  // The window starts and ends between clock edges, so the PHY model and the slot monitors count
  // exactly the same clocks.
  task automatic start_slot_window();
    @(negedge tb_top.clk);
    tb_top.u_phy.clear_counters();
    rsd_slot_pkg::clear();
  endtask

  task automatic report_slots(input string name);
    @(negedge tb_top.clk);
    for (int pc = 0; pc < 2; pc++) begin
      longint unsigned columns, phy_empty;
      columns = tb_top.u_phy.reads(pc) + tb_top.u_phy.writes(pc);
      phy_empty = 2 * tb_top.u_phy.clocks() - columns;
      $display("SLOTS %s %s", name, rsd_slot_pkg::summary(pc));
      $display("ROWS %s pc%0d clocks %0d ACT %0d PRE %0d PREA %0d AP %0d REFpb %0d REFab %0d RD %0d WR %0d", name,
               pc, tb_top.u_phy.clocks(), tb_top.u_phy.activates(pc), tb_top.u_phy.precharges(pc),
               tb_top.u_phy.precharge_alls(pc), tb_top.u_phy.auto_precharges(pc),
               tb_top.u_phy.refreshes_per_bank(pc), tb_top.u_phy.refreshes_all_bank(pc), tb_top.u_phy.reads(pc),
               tb_top.u_phy.writes(pc));
      if (rsd_slot_pkg::slots[pc] != 2 * tb_top.u_phy.clocks())
        fail("tests", $sformatf("slot monitor of PC%0d counted %0d slots, the PHY model %0d clocks", pc,
                                rsd_slot_pkg::slots[pc], tb_top.u_phy.clocks()));
      if (rsd_slot_pkg::empty[pc] != phy_empty)
        fail("tests", $sformatf("slot monitor of PC%0d counted %0d empty slots, the PHY model %0d", pc,
                                rsd_slot_pkg::empty[pc], phy_empty));
      if (rsd_slot_pkg::cause_sum(pc) != rsd_slot_pkg::empty[pc])
        fail("tests", $sformatf("causes of PC%0d add up to %0d, not to the %0d empty slots", pc,
                                rsd_slot_pkg::cause_sum(pc), rsd_slot_pkg::empty[pc]));
    end
  endtask

  // USE CASE 1: STREAMING READS
  task automatic test_stream();
    longint unsigned first_clock, beats_at_start, window = 200000;
    logic [31:0] address;
    real efficiency;
    int id;
    start();
    address = mapped_base(0);
    id = 0;
    fork
      forever begin
        while (tb_top.u_axi.ar_queue.size() > 8) @(posedge tb_top.clk);
        issue_read(id, chunk(address));
        id = (id + 1) % 16;
        address += 128;
        if (address[29:0] == 0) address = mapped_base(0);
        @(posedge tb_top.clk);
        while (tb_top.u_axi.ar_queue.size() > 8) @(posedge tb_top.clk);
      end
      begin
        wait (tb_top.u_axi.ar_count > 0);
        start_slot_window();
        first_clock = tb_top.u_scoreboard.clock_count;
        beats_at_start = tb_top.u_axi.r_count;
        clocks(int'(window));
        efficiency = 100.0 * real'(tb_top.u_axi.r_count - beats_at_start) / real'(window * PEAK_BEATS_PER_CLOCK);
        report_slots("stream");
      end
    join_any
    disable fork;
    $display("MEASURE stream_efficiency %0.2f target 90", efficiency);
    if (efficiency < 90.0) fail("tests", $sformatf("stream efficiency %0.2f%% below 90%%", efficiency));
    wait_idle();
    require_checked(100000);
  endtask

  // USE CASE 2: MIXED TRAINING TRAFFIC
  // Two reads per write, eight 128-byte requests per opened row, rows
  // scattered over every bank.
  task automatic test_mixed();
    longint unsigned window = 100000;
    real utilization;
    logic [31:0] row_base;
    start();
    fork
      forever begin
        row_base = mapped_base($urandom_range(NUM_SIDS - 1)) | ($urandom_range(32'h7fff) << 15)
                   | ($urandom_range(3) << 13) | ($urandom_range(7) << 7);
        for (int c = 0; c < 8; c++) begin
          int id = $urandom_range(31);
          if ($urandom_range(2) == 0) issue_write(id, chunk(row_base + c * 1024));
          else issue_read(id, chunk(row_base + c * 1024));
        end
        while (tb_top.u_axi.pending() > 48) @(posedge tb_top.clk);
      end
      begin
        clocks(5000);
        start_slot_window();
        clocks(int'(window));
        utilization = 100.0 * tb_top.data_bus_utilization();
        report_slots("mixed");
      end
    join_any
    disable fork;
    $display("MEASURE mixed_utilization %0.2f target 80", utilization);
    if (utilization < 80.0) fail("tests", $sformatf("mixed utilization %0.2f%% below 80%%", utilization));
    wait_idle();
    require_checked(100000);
  endtask

  // O2: FORWARDING WHILE ONE COLUMN POSITION STREAMS
  task automatic test_o2();
    logic [31:0] target, stream;
    start();
    stream = mapped_base(0) + 32'h0100_0000;
    for (int i = 0; i < 300; i++) begin
      target = mapped_base(0) + 32'h0200_0000 + ($urandom_range(255) << 7);
      for (int k = 0; k < 24; k++) issue_read(k % 8, column(stream + ((i * 24 + k) << 7), 0));
      issue_write(8, chunk(target));
      issue_read(9, chunk(target));
      issue_read(10, column(target, 0));
      for (int k = 0; k < 8; k++) issue_read(k % 8, column(stream + ((i * 24 + k) << 7), 0));
      if (i % 8 == 7) wait_idle();
    end
    wait_idle();
    require_checked(100000);
  endtask

  // O3: MERGE WITH HAZARDS
  // R_a col 2, W0 cols 2-3, R_b col 3, W1 cols 0-1, W2 col 2 in one chunk,
  // presented one per clock; the final read must hold W2 in column 2.
  task automatic o3_write(input int id, input logic [31:0] chunk_addr, input logic [3:0] columns);
    logic [1023:0] data[$];
    logic [127:0] strb[$];
    logic [1023:0] d;
    logic [127:0] s;
    for (int word = 0; word < 32; word++) d[word*32+:32] = $urandom;
    s = '0;
    for (int c = 0; c < 4; c++) if (columns[c]) s[c*32+:32] = '1;
    data.push_back(d);
    strb.push_back(s);
    tb_top.u_axi.write(id, chunk_addr, 0, 7, INCR, data, strb);
  endtask

  task automatic test_o3();
    logic [31:0] target;
    start();
    for (int i = 0; i < 200; i++) begin
      int ida = $urandom_range(3), idb = 4 + $urandom_range(3), idw = 8 + $urandom_range(7);
      target = mapped_base($urandom_range(NUM_SIDS - 1)) + ($urandom_range(1023) << 7);
      tb_top.u_axi.w_before_aw = i[0];
      @(posedge tb_top.clk);
      issue_read(ida, column(target, 2));
      @(posedge tb_top.clk);
      o3_write(idw, target, 4'b1100);
      @(posedge tb_top.clk);
      issue_read(idb, column(target, 3));
      @(posedge tb_top.clk);
      o3_write($urandom_range(1) ? idw : idw ^ 1, target, 4'b0011);
      @(posedge tb_top.clk);
      o3_write($urandom_range(1) ? idw : idw ^ 2, target, 4'b0100);
      wait_idle();
      issue_read(ida, chunk(target));
      wait_idle();
    end
    require_checked(200 * 192);
  endtask

  // O5: ROB LINK IN THE CLOCK OF THE TAIL'S LAST BEAT
  // The second AR of one ID is handshaked at every offset around the first
  // chunk's last beat, which RREADY releases.
  task automatic test_o5();
    logic [31:0] address;
    longint unsigned reads = 0;
    start();
    for (int round = 0; round < 3; round++) begin
      for (int offset = 0; offset < 24; offset++) begin
        address = mapped_base(0) + ((round * 64 + offset) << 7);
        tb_top.u_axi.hold_r = 1;
        issue_read(7, '{addr: address, len: round, size: 7, burst: INCR});
        reads++;
        wait (tb_top.s_axi_rvalid === 1'b1);
        clocks(4);
        issue_read(7, '{addr: address + 32'h0100_0000, len: round, size: 7, burst: INCR});
        reads++;
        wait (tb_top.u_axi.ar_count == reads);
        clocks(offset);
        tb_top.u_axi.hold_r = 0;
        wait_reads(reads, 5000);
      end
    end
    wait_idle();
    require_checked(128 * 2 * 24 * 3);
  endtask

  // REGISTERS AND SPECIFICATION FIGURES
  localparam logic [11:0] REG_SR_IDLE = 12'h0C4;
  localparam logic [11:0] REG_RMW_RESERVE = 12'h0D0;
  localparam int CTRL_SR_REQ = 1;
  localparam int STATUS_PC0_IN_SR = 3;
  localparam int STATUS_PC1_IN_SR = 4;
  localparam int ERROR_DEBT_LIMIT = 1;
  localparam int ERROR_AGE_CAP = 2;
  localparam int ERROR_UPDATE_LONG = 3;
  localparam int COUNTER_RMWS = 9;
  localparam int AGE_CAP_CLOCKS = 10240;  // AGE_CAP reset value
  localparam int TXS_CLOCKS = 144;  // 360 ns
  localparam int CMD_SRE = 6;
  localparam int CMD_SRX = 7;
  localparam logic [14:0] MASK_RESET[5] = '{15'h0421, 15'h0842, 15'h1084, 15'h2108, 15'h4210};

  // Chunk address of a place in the DRAM under the reset hash masks.
  function automatic logic [31:0] chunk_address(input int sid, input int pc, input int bg, input int ba, input int row,
                                                input int position);
    logic [14:0] r = 15'(row);
    logic [31:0] a = '0;
    a[31:30] = 2'(sid);
    a[29:15] = r;
    a[12:10] = 3'(position);
    a[7] = pc[0] ^ (^(r & MASK_RESET[0]));
    a[8] = bg[0] ^ (^(r & MASK_RESET[1]));
    a[9] = bg[1] ^ (^(r & MASK_RESET[2]));
    a[13] = ba[0] ^ (^(r & MASK_RESET[3]));
    a[14] = ba[1] ^ (^(r & MASK_RESET[4]));
    return a;
  endfunction

  function automatic logic [31:0] random_chunk_in(input int pc, input int row_first, input int rows);
    return chunk_address($urandom_range(NUM_SIDS - 1), pc, $urandom_range(3), $urandom_range(3),
                         row_first + $urandom_range(rows - 1), $urandom_range(7));
  endfunction

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] data);
    bit slverr;
    tb_top.u_apb.apb_write(offset, data, 4'hf, slverr);
    if (slverr) fail("tests", $sformatf("PSLVERR writing %08x to 0x%03x", data, offset));
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] data);
    bit slverr;
    tb_top.u_apb.apb_read(offset, data, slverr);
    if (slverr) fail("tests", $sformatf("PSLVERR reading 0x%03x", offset));
  endtask

  task automatic expect_no_errors(input string when);
    logic [31:0] data;
    reg_read(tb_top.REG_ERROR, data);
    if (data[ERROR_AGE_CAP]) fail("tests", $sformatf("ERROR.AGE_CAP set %s", when));
    if (data[ERROR_DEBT_LIMIT]) fail("tests", $sformatf("ERROR.DEBT_LIMIT set %s", when));
    if (data[ERROR_UPDATE_LONG]) fail("tests", $sformatf("ERROR.UPDATE_LONG set %s", when));
  endtask

  function automatic logic [11:0] counter_offset(input int pc, input int n);
    return 12'h200 + 12'(pc * 'h40) + 12'(4 * n);
  endfunction

  // PORT MONITOR
  // Waits from AR handshake to RLAST, AR channel use, and self-refresh
  // commands on the row slot.
  longint unsigned read_ar_clock[256][$];
  int worst_read_wait = 0;
  longint unsigned ar_valid_clocks = 0;
  longint unsigned ar_stall_clocks = 0;
  longint unsigned sre_clocks[2][$];
  longint unsigned srx_clocks[2][$];
  longint unsigned last_column_clock[2] = '{0, 0};

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 256; id++) read_ar_clock[id].delete();
    end else begin
      if (tb_top.s_axi_arvalid) ar_valid_clocks++;
      if (tb_top.s_axi_arvalid && !tb_top.s_axi_arready) ar_stall_clocks++;
      if (tb_top.s_axi_arvalid && tb_top.s_axi_arready) read_ar_clock[tb_top.s_axi_arid].push_back(cycle);
      if (tb_top.s_axi_rvalid && tb_top.s_axi_rready && tb_top.s_axi_rlast && read_ar_clock[tb_top.s_axi_rid].size() > 0)
      begin
        automatic int waited = int'(cycle - read_ar_clock[tb_top.s_axi_rid].pop_front());
        if (waited > worst_read_wait) worst_read_wait = waited;
      end
      for (int pc = 0; pc < 2; pc++) begin
        if (tb_top.phy_col_valid[pc*2+:2] != 2'b00) last_column_clock[pc] = cycle;
        if (tb_top.phy_row_valid[pc] && tb_top.phy_row_cmd[pc*3+:3] == 3'(CMD_SRE)) sre_clocks[pc].push_back(cycle);
        if (tb_top.phy_row_valid[pc] && tb_top.phy_row_cmd[pc*3+:3] == 3'(CMD_SRX)) srx_clocks[pc].push_back(cycle);
      end
    end
  end

  function automatic longint first_after(input longint unsigned events[$], input longint unsigned from);
    foreach (events[i]) if (events[i] >= from) return longint'(events[i]);
    return -1;
  endfunction

  // USE CASE 3: GATHER
  // Uniform random 32-byte reads over every mapped byte, one AR each, from
  // all 256 IDs, with RREADY always high. One AR per clock is 25% of peak, so
  // the test also reports the ACT rate reached per pseudo-channel, against
  // the 0.6 per clock that 30% needs, and which side held the throughput.
  task automatic test_gather();
    longint unsigned window, reads_at_start, ar_at_start, valid_at_start, stall_at_start;
    real throughput, ar_rate, valid_share, stall_share, act_rate[2];
    string limit;
    if (!$value$plusargs("WINDOW=%d", window)) window = 100000;
    start();
    fork
      forever begin
        logic [31:0] address;
        while (tb_top.u_axi.ar_queue.size() > 16) @(posedge tb_top.clk);
        address = mapped_base($urandom_range(NUM_SIDS - 1)) | ($urandom & 32'h3fff_ffe0);
        issue_read($urandom_range(255), column(address, 0));
      end
      begin
        clocks(5000);
        start_slot_window();
        worst_read_wait = 0;
        reads_at_start = tb_top.u_axi.r_last_count;
        ar_at_start = tb_top.u_axi.ar_count;
        valid_at_start = ar_valid_clocks;
        stall_at_start = ar_stall_clocks;
        clocks(int'(window));
        throughput = 100.0 * 32.0 * real'(tb_top.u_axi.r_last_count - reads_at_start) / (128.0 * real'(window));
        ar_rate = real'(tb_top.u_axi.ar_count - ar_at_start) / real'(window);
        valid_share = 100.0 * real'(ar_valid_clocks - valid_at_start) / real'(window);
        stall_share = 100.0 * real'(ar_stall_clocks - stall_at_start) / real'(window);
        for (int pc = 0; pc < 2; pc++) act_rate[pc] = tb_top.u_phy.activate_rate(pc);
        report_slots("gather");
      end
    join_any
    disable fork;

    // One AR per clock with ARREADY almost never low means the port held it.
    limit = (stall_share < 1.0) ? "AR port" : "DRAM side";
    $display("MEASURE gather_throughput %0.2f target 30", throughput);
    $display("MEASURE gather_act_rate pc0 %0.3f pc1 %0.3f per clock, 0.6 needed for 30", act_rate[0], act_rate[1]);
    $display("MEASURE gather_ar_port accepted %0.3f per clock, ARVALID %0.2f%% ARREADY low %0.2f%% of clocks", ar_rate,
             valid_share, stall_share);
    $display("MEASURE gather_limit %s", limit);
    if (valid_share < 99.0) fail("tests", $sformatf("ARVALID high in only %0.2f%% of the window", valid_share));
    if (throughput < 30.0) fail("tests", $sformatf("gather throughput %0.2f%% below 30%%, limited by the %s", throughput,
                                                   limit));
    wait_idle();
    $display("MEASURE gather_worst_read_wait %0d clocks cap %0d", worst_read_wait, AGE_CAP_CLOCKS);
    if (worst_read_wait > AGE_CAP_CLOCKS)
      fail("tests", $sformatf("a read waited %0d clocks from AR to RLAST, over the age cap", worst_read_wait));
    expect_no_errors("after gather traffic");
    require_checked(32 * 1000);
  endtask

  // FULL QUEUES OF PARTIAL WRITES
  // Partial writes to distinct columns of PC0, each followed by a read of its
  // column from another ID, fill both queues of PC0. With R held, the reads
  // keep their entries, so every write must still reach the DRAM through the
  // reserved read entries. A last round fills the read queue with unrelated
  // reads first and mixes whole writes in.
  task automatic partial_column_write(input int id, input logic [31:0] address, input bit whole);
    logic [1023:0] d = random_beat();
    beat_write(id, address, d, whole ? 32'hffff_ffff : 32'h0000_ffff);
  endtask

  function automatic logic [1023:0] random_beat();
    for (int word = 0; word < 32; word++) random_beat[word*32+:32] = $urandom;
  endfunction

  // One beat of 32 bytes on the given byte lanes of its column
  task automatic beat_write(input int id, input logic [31:0] address, input logic [1023:0] d,
                            input logic [31:0] lanes);
    logic [1023:0] data[$];
    logic [127:0] strb[$];
    logic [127:0] s = '0;
    s[address[6:5]*32+:32] = lanes;
    data.push_back(d);
    strb.push_back(s);
    tb_top.u_axi.write(id, address, 0, 5, INCR, data, strb);
  endtask

  task automatic test_partial_full();
    int count = 2 * QUEUE_DEPTH;
    logic [31:0] written[$];
    logic [31:0] data;
    longint unsigned rmws_before, wr_before, partials = 0, waited;
    int backlog, backlog_max;
    start();
    reg_read(counter_offset(0, COUNTER_RMWS), data);
    rmws_before = data;
    for (int round = 0; round < 4; round++) begin
      bit hold = (round != 2);
      int expected_wr = 0;
      reg_write(REG_RMW_RESERVE, (round == 1) ? 1 : 2);
      tb_top.u_axi.hold_r = hold;
      written.delete();
      wr_before = tb_top.u_phy.writes(0);
      if (round == 3) begin
        for (int i = 0; i < QUEUE_DEPTH; i++)
          issue_read(200 + i % 8, chunk(chunk_address(0, 0, i % 4, 3, 3000 + i, i % 8)));
        clocks(200);
      end
      backlog_max = 0;
      fork
        for (int i = 0; i < count; i++) begin
          logic [31:0] address = column(chunk_address(0, 0, i % 4, (i / 4) % 3, 2000 + round * 100 + i, i % 8), i % 4)
              .addr;
          bit whole = (round == 3) && (i % 3 != 0);
          partial_column_write(i % 16, address, whole);
          if (round != 3) issue_read(16 + i % 16, column(address, 0));
          written.push_back(address);
          expected_wr++;
          if (!whole) partials++;
        end
        begin
          waited = 0;
          while (tb_top.u_phy.writes(0) - wr_before < expected_wr && waited < 40000) begin
            @(posedge tb_top.clk);
            backlog = int'(tb_top.u_axi.aw_count - tb_top.u_axi.b_count);
            if (backlog > backlog_max) backlog_max = backlog;
            waited++;
          end
        end
      join
      $display("MEASURE partial_full round %0d WR %0d of %0d in %0d clocks, R held %0d, AW without B at most %0d", round,
               tb_top.u_phy.writes(0) - wr_before, expected_wr, waited, hold, backlog_max);
      if (tb_top.u_phy.writes(0) - wr_before < expected_wr)
        fail("tests", $sformatf("round %0d: %0d of %0d WR reached the port in %0d clocks with R %s", round,
                                tb_top.u_phy.writes(0) - wr_before, expected_wr, waited, hold ? "held" : "free"));
      if (backlog_max < QUEUE_DEPTH / 2)
        fail("tests", $sformatf("round %0d: at most %0d writes waited for B, so the write queue never filled", round,
                                backlog_max));
      tb_top.u_axi.hold_r = 0;
      wait_idle();
      foreach (written[i]) issue_read(40 + i % 16, column(written[i], 0));
      wait_idle();
    end
    reg_read(counter_offset(0, COUNTER_RMWS), data);
    $display("MEASURE partial_full rmws %0d partial writes %0d", data - rmws_before, partials);
    if (data - rmws_before < partials)
      fail("tests", $sformatf("RMWS counted %0d for %0d partial writes", data - rmws_before, partials));
    expect_no_errors("after full queues of partial writes");
    require_checked(count * 4 * 32 * 2);
  endtask

  // SELF-REFRESH RACES
  // The idle timeout puts a pseudo-channel into self-refresh, and the entry
  // pays refresh debt before its SRE. A first round finds the clock of the
  // SRE after the last column command, and later rounds present a read and a
  // write at offsets swept from the timeout to past that SRE, so they arrive
  // during the entry or in self-refresh. Each wakes the channel, and a second
  // pair arrives a swept number of clocks after its SRX, most of them inside
  // tXS.
  task automatic settle_channel(input int pc, input logic [31:0] address, output longint unsigned mark);
    longint unsigned writes_before = tb_top.u_phy.writes(pc);
    longint unsigned deadline;
    issue_write(1, chunk(address));
    wait_idle();
    deadline = cycle + 5000;
    while (tb_top.u_phy.writes(pc) < writes_before + 4 && cycle < deadline) @(posedge tb_top.clk);
    if (tb_top.u_phy.writes(pc) < writes_before + 4) fail("tests", $sformatf("PC%0d write not issued in 5000 clocks", pc));
    while (cycle < last_column_clock[pc] + 32) @(posedge tb_top.clk);
    mark = last_column_clock[pc];
  endtask

  task automatic test_sr_race();
    int idle = 200;
    int rounds = 48;
    int entry_clock = -1, offset;
    int in_entry = 0, entry_completed = 0, in_self_refresh = 0, in_exit = 0;
    longint unsigned mark, arrival;
    longint sre, srx;
    logic [31:0] address, touched[$];
    logic [31:0] data;
    start();
    reg_write(REG_SR_IDLE, idle);

    // Calibration
    address = random_chunk_in(0, 100, 4000);
    touched.push_back(address);
    settle_channel(0, address, mark);
    while (first_after(sre_clocks[0], mark) < 0 && cycle < mark + idle + 20000) @(posedge tb_top.clk);
    sre = first_after(sre_clocks[0], mark);
    if (sre < 0) begin
      fail("tests", $sformatf("no SRE on PC0 within %0d clocks of idle with SR_IDLE %0d", idle + 20000, idle));
      return;
    end
    entry_clock = int'(sre - longint'(mark));
    $display("MEASURE sr_race SRE %0d clocks after the last column command, SR_IDLE %0d", entry_clock, idle);

    for (int round = 0; round < rounds; round++) begin
      int pc = round % 2;
      int waited = 0;
      address = random_chunk_in(pc, 100, 4000);
      touched.push_back(address);
      settle_channel(pc, address, mark);

      // Entry race
      offset = idle + (entry_clock + 100 - idle) * round / rounds;
      if (cycle < mark + offset) clocks(int'(mark + offset - cycle));
      address = random_chunk_in(pc, 100, 4000);
      issue_read(2, chunk(address));
      issue_write(3, chunk(random_chunk_in(pc, 100, 4000)));
      touched.push_back(address);
      while (tb_top.u_axi.ar_queue.size() > 0) @(posedge tb_top.clk);
      arrival = cycle;
      while (first_after(srx_clocks[pc], arrival) < 0 && waited < 2000) begin
        @(posedge tb_top.clk);
        waited++;
      end
      sre = first_after(sre_clocks[pc], mark);
      srx = first_after(srx_clocks[pc], arrival);
      if (arrival > mark + idle + 16 && (sre < 0 || sre >= longint'(arrival))) begin
        in_entry++;
        if (sre >= 0) entry_completed++;
      end
      if (sre >= 0 && sre < longint'(arrival)) in_self_refresh++;
      note("tests", $sformatf("round %0d PC%0d: request %0d clocks after idle, SRE at %0d, SRX at %0d", round, pc,
                              arrival - mark, (sre < 0) ? -1 : sre - longint'(mark),
                              (srx < 0) ? -1 : srx - longint'(mark)));
      // A request cancels an entry under way, so only an SRE that the request can meet (two clocks after
      // its handshake at most) must be followed by an SRX. A later SRE is a new entry after it was served.
      if (sre >= 0 && sre <= longint'(arrival) + 2 && srx < 0)
        fail("tests", $sformatf("PC%0d issued no SRX within 2000 clocks of a request", pc));

      // Exit race
      if (srx >= 0) begin
        offset = (round * 7) % (TXS_CLOCKS + 8);
        if (longint'(cycle) < srx + longint'(offset)) clocks(int'(srx + longint'(offset) - longint'(cycle)));
        address = random_chunk_in(pc, 100, 4000);
        issue_read(4, chunk(address));
        issue_write(5, chunk(random_chunk_in(pc, 100, 4000)));
        touched.push_back(address);
        while (tb_top.u_axi.ar_queue.size() > 0) @(posedge tb_top.clk);
        if (longint'(cycle) - srx <= longint'(TXS_CLOCKS)) in_exit++;
      end
      wait_idle();
    end
    $display("MEASURE sr_race rounds %0d in_entry %0d (SRE issued after %0d) in_self_refresh %0d in_txs %0d", rounds,
             in_entry, entry_completed, in_self_refresh, in_exit);
    if (in_entry == 0) fail("tests", "no request arrived between the idle timeout and an SRE");
    if (in_self_refresh == 0) fail("tests", "no request arrived while its pseudo-channel was in self-refresh");
    if (in_exit == 0) fail("tests", "no request arrived inside tXS");

    // Everything written reads back after its B.
    reg_write(REG_SR_IDLE, 0);
    foreach (touched[i]) issue_read(6 + i % 8, chunk(touched[i]));
    wait_idle();
    reg_read(tb_top.REG_STATUS, data);
    if (data[STATUS_PC0_IN_SR] || data[STATUS_PC1_IN_SR])
      fail("tests", $sformatf("STATUS %08x shows self-refresh after the last request", data));
    expect_no_errors("after the self-refresh races");
    require_checked(rounds * 2 * 128);
  endtask

  // ACCESS IN THE FIRST CLOCK AFTER EACH RESET
  // A reset in mid-traffic and a reset during self-refresh, each with a read
  // and a write presented on AXI and an APB read in the first clock after
  // the release. A reset during self-refresh needs a DRAM reset from the PHY,
  // so the device model powers up again and only fresh addresses are used
  // after it.
  task automatic reset_presenting(input int clocks_low, input logic [31:0] read_address, input logic [31:0] write_address,
                                  input bit dram_reset);
    logic [31:0] data, expected;
    longint unsigned ar_before, aw_before, w_before;
    bit slverr;
    #(tb_top.CLOCK_PS / 4);
    tb_top.rst_n = 1'b0;
    tb_top.u_axi.flush();
    rsd_model_reset(longint'(tb_top.u_scoreboard.clock_count));
    repeat (clocks_low) @(posedge tb_top.clk);
    if (dram_reset) begin
      tb_top.u_phy.g_pc[0].u_dev.device.power_up();
      tb_top.u_phy.g_pc[1].u_dev.device.power_up();
      tb_top.u_phy.g_pc[0].u_dev.device.stop_refresh();
      tb_top.u_phy.g_pc[1].u_dev.device.stop_refresh();
    end
    tb_top.u_axi.hold_r = 0;
    tb_top.u_axi.hold_b = 0;
    issue_read(5, chunk(read_address));
    issue_write(6, chunk(write_address));
    ar_before = tb_top.u_axi.ar_count;
    aw_before = tb_top.u_axi.aw_count;
    w_before = tb_top.u_axi.w_count;
    @(negedge tb_top.clk);
    tb_top.rst_n = 1'b1;

    tb_top.u_apb.apb_read(tb_top.REG_CONFIG, data, slverr);
    expected = (32'd15 << 20) | (32'd8 << 16) | (32'(QUEUE_DEPTH) << 8) | 32'(NUM_BANKS);
    if (slverr || data != expected)
      fail("tests", $sformatf("CONFIG %08x slverr %0d in the first clock after reset, expected %08x", data, slverr,
                              expected));
    tb_top.u_apb.apb_read(tb_top.REG_STATUS, data, slverr);
    if (slverr || data != 0) fail("tests", $sformatf("STATUS %08x slverr %0d after reset, expected 0", data, slverr));
    clocks(200);
    if (tb_top.s_axi_arvalid !== 1'b1 || tb_top.s_axi_awvalid !== 1'b1)
      fail("tests", "the AXI requests of the first clock are no longer presented");
    if (tb_top.u_axi.ar_count != ar_before || tb_top.u_axi.aw_count != aw_before || tb_top.u_axi.w_count != w_before)
      fail("tests", "AXI accepted a transfer after reset before INIT_START");
    tb_top.init_controller();
    wait_idle();
    issue_read(7, chunk(write_address));
    wait_idle();
  endtask

  task automatic test_reset_first();
    logic [31:0] base = mapped_base(0) + 32'h0030_0000;
    logic [31:0] fresh = mapped_base(NUM_SIDS - 1) + 32'h2000_0000;
    logic [31:0] data;
    start();
    tb_top.u_axi.r_ready_pct = 70;
    tb_top.u_axi.b_ready_pct = 70;

    // MID-TRAFFIC, THREE TIMES
    for (int i = 0; i < 32; i++) issue_write(i, chunk(base + 32'h8000 + i * 128));
    wait_idle();
    clocks(21000);
    for (int round = 0; round < 3; round++) begin
      fork
        random_traffic(3000, base, 32768, 15, 50, 64);
        clocks(800 + $urandom_range(1200));
      join_any
      disable fork;
      reset_presenting(4 + round * 3, base + 32'h8000 + round * 128, base + 32'h9000 + round * 128, 0);
      for (int i = 0; i < 32; i++) issue_read(i, chunk(base + 32'h8000 + i * 128));
      random_traffic(300, base, 32768, 15, 50, 64);
      wait_idle();
    end

    // DURING SELF-REFRESH
    reg_read(tb_top.REG_CTRL, data);
    reg_write(tb_top.REG_CTRL, data | (32'd1 << CTRL_SR_REQ));
    for (int waited = 0; waited < 20000; waited += 2) begin
      reg_read(tb_top.REG_STATUS, data);
      if (data[STATUS_PC0_IN_SR] && data[STATUS_PC1_IN_SR]) break;
    end
    if (!data[STATUS_PC0_IN_SR] || !data[STATUS_PC1_IN_SR])
      fail("tests", $sformatf("STATUS %08x, self-refresh not entered on SR_REQ", data));
    clocks(300);
    reset_presenting(6, fresh, fresh + 32'h0001_0000, 1);
    for (int i = 0; i < 8; i++) issue_write(i, chunk(fresh + 32'h0002_0000 + i * 128));
    wait_idle();
    for (int i = 0; i < 8; i++) issue_read(8 + i, chunk(fresh + 32'h0002_0000 + i * 128));
    wait_idle();
    expect_no_errors("after the resets");
    require_checked(32 * 128);
  endtask

  // AGE CAP UNDER PARTIAL WRITES ON HOT BLOCKS
  // Open policy, IDLE_CLOSE 0 and AGE_CAP 0 to 20 clocks above S, so a request is urgent almost as soon as
  // it is accepted and the registers still give a bound. Reads and 32-byte writes go to a few rows of two or
  // three banks per PC. Most writes are partial, some are whole, and whole chunk writes can merge. Idle gaps
  // let refresh pull the banks in, and PHY updates come and go. The age checker fails a wait at the cap.
  import "DPI-C" function longint rsd_age_service_time();

  localparam logic [11:0] REG_AGE_CAP = 12'h0CC;
  localparam logic [11:0] REG_IDLE_CLOSE = 12'h0D8;
  localparam logic [31:0] CTRL_OPEN = 32'h4;
  localparam int COUNTER_MERGES = 8;

  logic [31:0] hot_columns[$];  // 32-byte columns
  bit traffic_done;

  function automatic void draw_hot_columns();
    int used[$];
    hot_columns.delete();
    for (int pc = 0; pc < 2; pc++) begin
      used.delete();
      for (int b = $urandom_range(2, 3); b > 0; b--) begin
        int bank, first_row;
        bit taken;
        do begin
          bank = $urandom_range(NUM_BANKS - 1);
          taken = 0;
          foreach (used[k]) if (used[k] == bank) taken = 1;
        end while (taken);
        used.push_back(bank);
        first_row = $urandom_range(1000, 30000);
        for (int r = $urandom_range(2, 4); r > 0; r--) begin
          logic [31:0] block = chunk_address(bank / 16, pc, (bank / 4) % 4, bank % 4, first_row + 37 * r,
                                             $urandom_range(7));
          for (int c = $urandom_range(1, 3); c > 0; c--) hot_columns.push_back(column(block, $urandom_range(3)).addr);
        end
      end
    end
  endfunction

  // One beat of 32 bytes. A partial column has at least one strobe set and one clear.
  task automatic lane_write(input int id, input logic [31:0] address, input bit whole);
    logic [1023:0] d = random_beat();
    logic [31:0] lanes = '1;
    if (!whole) begin
      do lanes = $urandom & ($urandom_range(1) ? $urandom : 32'hffff_ffff); while (lanes == '0 || lanes == '1);
    end
    beat_write(id, address, d, lanes);
  endtask

  task automatic hot_request(input int id, output bit partial_write);
    logic [31:0] address = hot_columns[$urandom_range(hot_columns.size() - 1)];
    int kind = $urandom_range(99);
    partial_write = 0;
    if (kind < 40) issue_read(id, column(address, 0));
    else if (kind < 50) issue_read(id, chunk(address & ~32'h7f));
    else if (kind < 80) begin
      lane_write(id, address, 1'b0);
      partial_write = 1;
    end else if (kind < 90) lane_write(id, address, 1'b1);
    else issue_write(id, chunk(address & ~32'h7f));
  endtask

  task automatic hot_updates();
    while (!traffic_done) begin
      clocks($urandom_range(300, 3000));
      if (traffic_done) break;
      tb_top.u_phy.phy_update($urandom_range(10, 300));
    end
  endtask

  // RMWS and MERGES of both PCs
  task automatic counter_sums(output longint unsigned rmws, output longint unsigned merges);
    logic [31:0] data;
    rmws = 0;
    merges = 0;
    for (int pc = 0; pc < 2; pc++) begin
      reg_read(counter_offset(pc, COUNTER_RMWS), data);
      rmws += data;
      reg_read(counter_offset(pc, COUNTER_MERGES), data);
      merges += data;
    end
  endtask

  task automatic test_age_partial();
    longint service;
    int cap, bursts = 60;
    longint unsigned requests = 0, partials = 0, rmws = 0, merges = 0;
    start();
    service = rsd_age_service_time();
    if (service <= 0) begin
      fail("tests", $sformatf("the age model gives no service time (%0d) at the reset registers", service));
      return;
    end
    cap = int'(service) + $urandom_range(20);
    reg_write(tb_top.REG_CTRL, CTRL_OPEN);
    reg_write(REG_IDLE_CLOSE, 0);
    reg_write(REG_AGE_CAP, 32'(cap));
    counter_sums(rmws, merges);
    draw_hot_columns();
    note("tests", $sformatf("age_partial S %0d AGE_CAP %0d, %0d hot columns", service, cap, hot_columns.size()));
    clocks($urandom_range(2000, 5000));

    traffic_done = 0;
    fork
      hot_updates();
      begin
        for (int burst = 0; burst < bursts; burst++) begin
          int count = $urandom_range(20, 150);
          int read_limit = $urandom_range(QUEUE_DEPTH / 2, 2 * QUEUE_DEPTH);
          int write_limit = $urandom_range(QUEUE_DEPTH / 2, 2 * QUEUE_DEPTH);
          int gap = $urandom_range(0, 8);
          for (int i = 0; i < count; i++) begin
            bit partial_write;
            while (tb_top.u_axi.pending() > 8 || rsd_model_reads_outstanding() > read_limit ||
                   rsd_model_writes_outstanding() > write_limit)
              @(posedge tb_top.clk);
            hot_request($urandom_range(31), partial_write);
            requests++;
            if (partial_write) partials++;
            clocks($urandom_range(gap));
          end
          case ($urandom_range(3))
            0: begin
              wait_idle();
              clocks($urandom_range(500, 4000));
            end
            1: clocks($urandom_range(10, 400));
            default: ;
          endcase
        end
        traffic_done = 1;
      end
    join
    wait_idle();

    begin
      longint unsigned rmws_end, merges_end;
      counter_sums(rmws_end, merges_end);
      rmws = rmws_end - rmws;
      merges = merges_end - merges;
    end
    $display("MEASURE age_partial requests %0d partial writes %0d rmws %0d merges %0d S %0d cap %0d", requests,
             partials, rmws, merges, service, cap);
    if (rmws == 0) fail("tests", "no read-merge-write read was counted");
    if (merges == 0) fail("tests", "no write merged");
    expect_no_errors("after partial writes on hot blocks");
    require_checked(20000);
  endtask

  // PORT TURNS BETWEEN READS AND PARTIAL WRITES
  // One side streams to PC0 and keeps its own queue full, while single requests of the other side, to bank
  // groups 2 and 3 of PC0, must each be taken within FAIR_BOUND clocks. A read is timed from its AR handshake
  // to its last R beat, a write from its AW handshake to its B. Both tests also run a part with RMW_RESERVE
  // at 1.
  // A write has its B once its chunk is accepted, so writes without B wait at the queue port. Open reads
  // include those in the queue, so twice QUEUE_DEPTH of them leave at least QUEUE_DEPTH waiting at the port.
  localparam int FAIR_BOUND = 200;

  bit fair_watch = 0;
  longint unsigned fair_ar_clock = 0;
  longint unsigned fair_r_clock = 0;
  longint unsigned fair_rd_clock = 0;
  int fair_rd_bank = -1;
  int fair_rd_col = -1;
  int fair_rmw_keys[$];  // bank and column of each RMW read still to come
  longint unsigned fair_aw_clocks[$];
  longint unsigned fair_write_waits[$];
  longint unsigned fair_write_backlog = 0;  // AW without B at the last AR handshake
  longint unsigned fair_read_backlog = 0;  // AR without last R at the last AW handshake

  always @(posedge tb_top.clk) begin
    int bank, col;
    if (tb_top.rst_n && fair_watch) begin
      if (tb_top.s_axi_arvalid && tb_top.s_axi_arready) begin
        fair_ar_clock = cycle;
        fair_write_backlog = tb_top.u_axi.aw_count - tb_top.u_axi.b_count;
      end
      if (tb_top.s_axi_rvalid && tb_top.s_axi_rready && tb_top.s_axi_rlast) fair_r_clock = cycle;
      if (tb_top.s_axi_awvalid && tb_top.s_axi_awready) begin
        fair_aw_clocks.push_back(cycle);
        fair_read_backlog = tb_top.u_axi.ar_count - tb_top.u_axi.r_last_count;
      end
      if (tb_top.s_axi_bvalid && tb_top.s_axi_bready && fair_aw_clocks.size() > 0)
        fair_write_waits.push_back(cycle - fair_aw_clocks.pop_front());
      for (int port = 0; port < 2; port++) begin
        if (tb_top.phy_col_valid[port] && !tb_top.phy_col_write[port]) begin
          bank = int'(tb_top.phy_col_sid[port*2+:2]) * 16 + int'(tb_top.phy_col_bg[port*2+:2]) * 4 +
              int'(tb_top.phy_col_ba[port*2+:2]);
          col = int'(tb_top.phy_col_col[port*5+:5]);
          if (bank == fair_rd_bank && col == fair_rd_col && fair_rd_clock < fair_ar_clock) fair_rd_clock = cycle;
          for (int k = 0; k < fair_rmw_keys.size(); k++)
            if (fair_rmw_keys[k] == bank * 32 + col) begin
              fair_rmw_keys.delete(k);
              break;
            end
        end
      end
    end
  end

  // Partial writes of 32 bytes to two rows of each bank of groups 0 and 1, keeping four at the master
  task automatic partial_stream(input int sid);
    int id = 0;
    while (!traffic_done) begin
      int bank = $urandom_range(7);
      if (tb_top.u_axi.aw_queue.size() >= 4) begin
        @(posedge tb_top.clk);
        continue;
      end
      lane_write(id, column(chunk_address(sid, 0, bank / 4, bank % 4, 700 + $urandom_range(1), $urandom_range(7)),
                            $urandom_range(3)).addr, 1'b0);
      id = (id + 1) % 64;
    end
  endtask

  // Reads of 32 and 128 bytes to two rows of each bank of groups 0 and 1, keeping eight at the master
  task automatic read_stream(input int sid);
    int id = 0;
    while (!traffic_done) begin
      logic [31:0] block;
      int bank = $urandom_range(7);
      if (tb_top.u_axi.ar_queue.size() >= 8) begin
        @(posedge tb_top.clk);
        continue;
      end
      block = chunk_address(sid, 0, bank / 4, bank % 4, 900 + $urandom_range(1), $urandom_range(7));
      if ($urandom_range(1)) issue_read(id, chunk(block));
      else issue_read(id, column(block, $urandom_range(3)));
      id = (id + 1) % 64;
    end
  endtask

  task automatic test_fair_reads();
    int rounds = 160, worst = 0, worst_rd = 0, pressed = 0, late = 0, fewest = 64;
    int sid = $urandom_range(NUM_SIDS - 1);
    longint unsigned rmws_before;
    logic [31:0] data;
    start();
    reg_read(counter_offset(0, COUNTER_RMWS), data);
    rmws_before = data;
    fair_watch = 1;
    traffic_done = 0;
    fork
      partial_stream(sid);
      begin
        clocks(500);
        for (int i = 0; i < rounds; i++) begin
          logic [31:0] address;
          int bank = 8 + i % 8, wait_clocks = 0, position = i % 8, word = $urandom_range(3);
          longint unsigned reads_before = tb_top.u_axi.r_last_count;
          if (i == rounds / 2) reg_write(REG_RMW_RESERVE, 1);
          address = column(chunk_address(sid, 0, bank / 4, bank % 4, 3000 + i, position), word).addr;
          fair_rd_bank = sid * 16 + bank;
          fair_rd_col = position * 4 + word;
          issue_read(100 + i % 64, column(address, 0));
          while (tb_top.u_axi.r_last_count == reads_before && wait_clocks < 20 * FAIR_BOUND) begin
            @(posedge tb_top.clk);
            wait_clocks++;
          end
          if (tb_top.u_axi.r_last_count == reads_before) begin
            fail("tests", $sformatf("read %0d at %08x not answered within %0d clocks beside partial writes", i,
                                    address, 20 * FAIR_BOUND));
            break;
          end
          if (fair_write_backlog >= QUEUE_DEPTH) pressed++;
          if (int'(fair_write_backlog) < fewest) fewest = int'(fair_write_backlog);
          if (int'(fair_r_clock - fair_ar_clock) > worst) worst = int'(fair_r_clock - fair_ar_clock);
          if (fair_rd_clock > fair_ar_clock && int'(fair_rd_clock - fair_ar_clock) > worst_rd)
            worst_rd = int'(fair_rd_clock - fair_ar_clock);
          if (fair_r_clock - fair_ar_clock > FAIR_BOUND) begin
            late++;
            fail("tests", $sformatf(
                 "read %0d at %08x: AR in clock %0d, last R in clock %0d (%0d clocks, bound %0d), RD in clock %0d, %0d writes without B at its AR",
                 i, address, fair_ar_clock, fair_r_clock, fair_r_clock - fair_ar_clock, FAIR_BOUND,
                 fair_rd_clock, fair_write_backlog));
          end
          clocks($urandom_range(40));
        end
        traffic_done = 1;
      end
    join
    wait_idle();
    fair_watch = 0;
    reg_read(counter_offset(0, COUNTER_RMWS), data);
    $display("MEASURE fair_reads worst AR to last R %0d clocks, AR to RD %0d, bound %0d, %0d of %0d reads late, %0d met %0d or more writes without B (fewest %0d), %0d RMW reads",
             worst, worst_rd, FAIR_BOUND, late, rounds, pressed, QUEUE_DEPTH, fewest, data - rmws_before);
    if (pressed < rounds / 2)
      fail("tests", $sformatf("only %0d of %0d reads met %0d or more writes without B", pressed, rounds, QUEUE_DEPTH));
    expect_no_errors("after reads beside partial writes");
    require_checked(rounds * 32);
  endtask

  // The next round waits for the RMW read of every write of the round, and the clocks of its data and merge,
  // so each write finds a read entry free for its RMW read and waits for the port alone.
  task automatic test_fair_partials();
    int rounds = 120, worst = 0, pressed = 0, late = 0, timed = 0, worst_rmw = 0, fewest = 128;
    int sid = $urandom_range(NUM_SIDS - 1);
    logic [31:0] written[$];
    start();
    fair_watch = 1;
    traffic_done = 0;
    fork
      read_stream(sid);
      begin
        clocks(500);
        for (int i = 0; i < rounds; i++) begin
          int writes = (i >= 2 * rounds / 3) ? 2 : 1, wait_clocks = 0;
          longint unsigned writes_before = tb_top.u_axi.b_count;
          if (i == rounds / 3) reg_write(REG_RMW_RESERVE, 1);
          if (i == 2 * rounds / 3) reg_write(REG_RMW_RESERVE, 2);
          fair_write_waits.delete();
          fair_rmw_keys.delete();
          for (int k = 0; k < writes; k++) begin
            int bank = 8 + (2 * i + k) % 8, position = $urandom_range(7), word = $urandom_range(3);
            logic [31:0] address = column(chunk_address(sid, 0, bank / 4, bank % 4, 4000 + i, position), word).addr;
            lane_write(200 + k, address, 1'b0);
            written.push_back(address);
            fair_rmw_keys.push_back((sid * 16 + bank) * 32 + position * 4 + word);
          end
          while (tb_top.u_axi.b_count < writes_before + writes && wait_clocks < 20 * FAIR_BOUND) begin
            @(posedge tb_top.clk);
            wait_clocks++;
          end
          if (tb_top.u_axi.b_count < writes_before + writes) begin
            fail("tests", $sformatf("partial write %0d has no B within %0d clocks beside a read stream", i,
                                    20 * FAIR_BOUND));
            break;
          end
          if (fair_read_backlog >= 2 * QUEUE_DEPTH) pressed++;
          if (int'(fair_read_backlog) < fewest) fewest = int'(fair_read_backlog);
          foreach (fair_write_waits[k]) begin
            timed++;
            if (int'(fair_write_waits[k]) > worst) worst = int'(fair_write_waits[k]);
            if (fair_write_waits[k] > FAIR_BOUND) begin
              late++;
              fail("tests", $sformatf("partial write %0d.%0d: B %0d clocks after its AW (bound %0d), %0d reads open at its AW",
                                      i, k, fair_write_waits[k], FAIR_BOUND, fair_read_backlog));
            end
          end
          while (fair_rmw_keys.size() > 0 && wait_clocks < AGE_CAP_CLOCKS) begin
            @(posedge tb_top.clk);
            wait_clocks++;
          end
          if (fair_rmw_keys.size() > 0) begin
            fail("tests", $sformatf("round %0d: %0d RMW reads not on the port %0d clocks after the AW", i,
                                    fair_rmw_keys.size(), wait_clocks));
            break;
          end
          if (wait_clocks > worst_rmw) worst_rmw = wait_clocks;
          clocks(30 + $urandom_range(40));
        end
        traffic_done = 1;
      end
    join
    wait_idle();
    fair_watch = 0;
    $display("MEASURE fair_partials worst AW to B %0d clocks, bound %0d, %0d of %0d writes late, %0d of %0d rounds met %0d or more open reads (fewest %0d), RMW reads within %0d clocks",
             worst, FAIR_BOUND, late, timed, pressed, rounds, 2 * QUEUE_DEPTH, fewest, worst_rmw);
    if (timed == 0) fail("tests", "no partial write was timed");
    if (pressed < rounds / 2)
      fail("tests", $sformatf("only %0d of %0d rounds met %0d or more open reads", pressed, rounds, 2 * QUEUE_DEPTH));
    foreach (written[i]) issue_read(40 + i % 16, column(written[i], 0));
    wait_idle();
    expect_no_errors("after partial writes beside a read stream");
    require_checked(written.size() * 32);
  endtask

  // DISPATCH
  task automatic run(input string name);
    case (name)
      "smoke": test_smoke();
      "bursts": test_bursts();
      "partial": test_partial();
      "random": test_random();
      "decerr": test_decerr();
      "raw_order": test_raw_order();
      "outstanding": test_outstanding();
      "reset_mid": test_reset_mid();
      "first_cycle": test_first_cycle();
      "stream": test_stream();
      "mixed": test_mixed();
      "o2": test_o2();
      "o3": test_o3();
      "o5": test_o5();
      "gather": test_gather();
      "partial_full": test_partial_full();
      "sr_race": test_sr_race();
      "reset_first": test_reset_first();
      "age_partial": test_age_partial();
      "fair_reads": test_fair_reads();
      "fair_partials": test_fair_partials();
      default: fail("tests", {"unknown test ", name});
    endcase
  endtask

endmodule
