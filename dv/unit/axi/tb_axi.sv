module tb_axi;

  localparam int NUM_BANKS = 48;
  localparam int QD = 32;
  localparam int IDW = 8;
  localparam int ROW_W = 15;
  localparam int EW = $clog2(QD);
  localparam int NUM_SIDS = NUM_BANKS / 16;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   init_ready = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [IDW-1:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid = 1'b0;
  logic awready;
  logic [1023:0] wdata;
  logic [127:0] wstrb;
  logic wlast;
  logic wvalid = 1'b0;
  logic wready;
  logic [IDW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [IDW-1:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid = 1'b0;
  logic arready;
  logic [IDW-1:0] rid;
  logic [1023:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;
  logic [ROW_W-1:0] mask_pc, mask_bg0, mask_bg1, mask_ba0, mask_ba1;
  logic [1:0] axi_rd_valid;
  logic [5:0] axi_rd_bank;
  logic [ROW_W-1:0] axi_rd_row;
  logic [2:0] axi_rd_chunk;
  logic [3:0] axi_rd_mask;
  logic [1:0] rq_rd_ready = '0;
  logic [2*EW-1:0] rq_rd_entry = '0;
  logic [1:0] axi_wr_valid;
  logic [5:0] axi_wr_bank;
  logic [ROW_W-1:0] axi_wr_row;
  logic [2:0] axi_wr_chunk;
  logic [3:0] axi_wr_mask;
  logic [127:0] axi_wr_strb;
  logic [1023:0] axi_wr_data;
  logic [1:0] rq_wr_ready = '0;
  logic [2*QD-1:0] rq_rd_done = '0;
  logic [1:0] axi_drain_valid;
  logic [2*EW-1:0] axi_drain_entry;
  logic [1:0] rq_drain_grant = '0;
  logic [2*1024-1:0] rq_drain_data;
  logic [1:0] axi_free_valid;
  logic [2*EW-1:0] axi_free_entry;
  logic axi_decerr;
  logic [31:0] axi_decerr_addr;

  rsd_axi #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QD),
      .AXI_ID_W(IDW),
      .ROW_W(ROW_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(1'b0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(1'b1),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .init_ready(init_ready),
      .cfg_mask_pc(mask_pc),
      .cfg_mask_bg0(mask_bg0),
      .cfg_mask_bg1(mask_bg1),
      .cfg_mask_ba0(mask_ba0),
      .cfg_mask_ba1(mask_ba1),
      .axi_rd_valid(axi_rd_valid),
      .axi_rd_bank(axi_rd_bank),
      .axi_rd_row(axi_rd_row),
      .axi_rd_chunk(axi_rd_chunk),
      .axi_rd_mask(axi_rd_mask),
      .rq_rd_ready(rq_rd_ready),
      .rq_rd_entry(rq_rd_entry),
      .axi_wr_valid(axi_wr_valid),
      .axi_wr_bank(axi_wr_bank),
      .axi_wr_row(axi_wr_row),
      .axi_wr_chunk(axi_wr_chunk),
      .axi_wr_mask(axi_wr_mask),
      .axi_wr_strb(axi_wr_strb),
      .axi_wr_data(axi_wr_data),
      .rq_wr_ready(rq_wr_ready),
      .rq_rd_done(rq_rd_done),
      .axi_drain_valid(axi_drain_valid),
      .axi_drain_entry(axi_drain_entry),
      .rq_drain_grant(rq_drain_grant),
      .rq_drain_data(rq_drain_data),
      .axi_free_valid(axi_free_valid),
      .axi_free_entry(axi_free_entry),
      .axi_decerr(axi_decerr),
      .axi_decerr_addr(axi_decerr_addr)
  );

  // KNOBS
  int rd_ready_pct = 100;
  int wr_ready_pct = 100;
  int grant_pct = 100;
  int rready_pct = 100;
  int bready_pct = 100;
  int wvalid_pct = 100;
  int avalid_pct = 100;
  int done_min = 2;
  int done_max = 20;

  int errors = 0;
  int total_errors = 0;
  int bypass_count = 0;
  string fail_reason = "";

  function automatic void fail(string msg);
    if (errors == 0) fail_reason = msg;
    errors++;
    if (errors < 10) $display("  error at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // INDEPENDENT ADDRESS MODEL
  function automatic bit parity(logic [ROW_W-1:0] v);
    return ^v;
  endfunction

  function automatic void map_addr(input logic [31:0] a, output bit pc, output logic [5:0] bank,
                                   output logic [ROW_W-1:0] row, output logic [2:0] chunk);
    logic [ROW_W-1:0] r;
    logic [1:0] bg, ba;
    r = a[15+:ROW_W];
    pc = a[7] ^ parity(r & mask_pc);
    bg = {a[9] ^ parity(r & mask_bg1), a[8] ^ parity(r & mask_bg0)};
    ba = {a[14] ^ parity(r & mask_ba1), a[13] ^ parity(r & mask_ba0)};
    bank = {a[31:30], bg, ba};
    row = r;
    chunk = a[12:10];
  endfunction

  // Block address of a queue chunk, by undoing the hash.
  function automatic logic [31:0] unmap(bit pc, logic [5:0] bank, logic [ROW_W-1:0] row,
                                        logic [2:0] chunk);
    logic [31:0] a;
    a = '0;
    a[31:30] = bank[5:4];
    a[15+:ROW_W] = row;
    a[12:10] = chunk;
    a[7] = pc ^ parity(row & mask_pc);
    a[8] = bank[2] ^ parity(row & mask_bg0);
    a[9] = bank[3] ^ parity(row & mask_bg1);
    a[13] = bank[0] ^ parity(row & mask_ba0);
    a[14] = bank[1] ^ parity(row & mask_ba1);
    return a;
  endfunction

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    logic [31:0] h;
    h = a * 32'h9e3779b1;
    return h[31:24] ^ h[15:8];
  endfunction

  typedef struct {
    logic [IDW-1:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } cmd_t;

  // Beat address and byte lanes per the AXI burst rules.
  function automatic void beat_info(cmd_t c, int i, output logic [31:0] a, output int lo,
                                    output int hi);
    int nb;
    longint aligned, wrap_bytes, lower, start;
    nb = 1 << c.size;
    aligned = (c.addr / nb) * nb;
    case (c.burst)
      2'd0: a = c.addr;
      2'd1: a = (i == 0) ? c.addr : 32'(aligned + i * nb);
      default: begin
        wrap_bytes = nb * (c.len + 1);
        lower = (c.addr / wrap_bytes) * wrap_bytes;
        a = 32'(lower + ((c.addr - lower) + i * nb) % wrap_bytes);
      end
    endcase
    start = (a / nb) * nb;
    lo = a % 128;
    hi = int'((start % 128) + nb - 1);
  endfunction

  function automatic bit is_err(logic [31:0] a);
    return a[31:30] >= NUM_SIDS;
  endfunction

  // READ SCOREBOARD
  typedef struct packed {
    bit pc;
    logic [5:0] bank;
    logic [ROW_W-1:0] row;
    logic [2:0] chunk;
    logic [3:0] mask;
  } rd_chunk_t;

  typedef struct {
    logic [31:0] block;
    int lo;
    int hi;
    bit last;
    bit err;
  } beat_t;

  rd_chunk_t exp_rd_chunks[$];
  beat_t exp_beats[int][$];
  int reads_sent, reads_done, rd_chunks_seen, rd_beats_seen;
  int decerr_expected[logic [31:0]];
  int decerr_seen[logic [31:0]];
  int decerr_expected_total, decerr_seen_total;

  function automatic void expect_read(cmd_t c);
    logic [31:0] a, prev_block;
    int lo, hi;
    rd_chunk_t ch;
    beat_t b;
    bit open;
    open = 0;
    if (is_err(c.addr)) begin
      decerr_expected[c.addr]++;
      decerr_expected_total++;
    end
    for (int i = 0; i <= c.len; i++) begin
      beat_info(c, i, a, lo, hi);
      b.block = {a[31:7], 7'd0};
      b.lo = lo;
      b.hi = hi;
      b.last = (i == c.len);
      b.err = is_err(c.addr);
      exp_beats[int'(c.id)].push_back(b);
      if (b.err) continue;
      if (!open || b.block != prev_block) begin
        if (open) exp_rd_chunks.push_back(ch);
        map_addr(b.block, ch.pc, ch.bank, ch.row, ch.chunk);
        ch.mask = '0;
        open = 1;
        prev_block = b.block;
      end
      for (int col = lo / 32; col <= hi / 32; col++) ch.mask[col] = 1'b1;
    end
    if (open) exp_rd_chunks.push_back(ch);
  endfunction

  // WRITE SCOREBOARD
  typedef struct {
    bit pc;
    logic [5:0] bank;
    logic [ROW_W-1:0] row;
    logic [2:0] chunk;
    logic [3:0] mask;
    logic [127:0] strb;
    logic [1023:0] data;
  } wr_chunk_t;

  typedef struct {
    logic [1023:0] data;
    logic [127:0] strb;
    bit last;
  } wbeat_t;

  typedef struct {
    logic [IDW-1:0] id;
    logic [1:0] resp;
    int chunks_through;
  } bexp_t;

  cmd_t aw_seen[$];
  wbeat_t w_seen[$];
  wr_chunk_t exp_wr_chunks[$];
  wr_chunk_t wr_got[$];
  bexp_t exp_b[$];
  int exp_wr_chunk_total, wr_chunks_seen, writes_sent, writes_done;

  function automatic void build_writes();
    cmd_t   c;
    wbeat_t wb;
    logic [31:0] a, prev_block;
    int lo, hi;
    wr_chunk_t ch;
    bit open;
    bexp_t be;
    while (aw_seen.size() > 0 && w_seen.size() > aw_seen[0].len) begin
      c = aw_seen.pop_front();
      open = 0;
      if (is_err(c.addr)) begin
        decerr_expected[c.addr]++;
        decerr_expected_total++;
      end
      for (int i = 0; i <= c.len; i++) begin
        wb = w_seen.pop_front();
        if (wb.last != (i == c.len)) fail("bench WLAST placement");
        if (is_err(c.addr)) continue;
        beat_info(c, i, a, lo, hi);
        if (!open || {a[31:7], 7'd0} != prev_block) begin
          if (open && ch.strb != 0) begin
            exp_wr_chunks.push_back(ch);
            exp_wr_chunk_total++;
          end
          map_addr({a[31:7], 7'd0}, ch.pc, ch.bank, ch.row, ch.chunk);
          ch.strb = '0;
          ch.data = '0;
          open = 1;
          prev_block = {a[31:7], 7'd0};
        end
        for (int j = 0; j < 128; j++) begin
          if (wb.strb[j]) begin
            ch.strb[j] = 1'b1;
            ch.data[j*8+:8] = wb.data[j*8+:8];
          end
        end
      end
      if (open && ch.strb != 0) begin
        exp_wr_chunks.push_back(ch);
        exp_wr_chunk_total++;
      end
      be.id = c.id;
      be.resp = is_err(c.addr) ? 2'd3 : 2'd0;
      be.chunks_through = exp_wr_chunk_total;
      exp_b.push_back(be);
    end
  endfunction

  // MASTER QUEUES
  cmd_t   ar_todo[$];
  cmd_t   aw_todo[$];
  wbeat_t w_todo [$];

  // W beats with strobes inside each beat's lanes; pct sets how many lanes are written.
  function automatic void queue_write(cmd_t c, int strb_pct);
    wbeat_t wb;
    logic [31:0] a;
    int lo, hi;
    aw_todo.push_back(c);
    for (int i = 0; i <= c.len; i++) begin
      beat_info(c, i, a, lo, hi);
      for (int j = 0; j < 32; j++) wb.data[j*32+:32] = $urandom();
      wb.strb = '0;
      for (int j = lo; j <= hi; j++) wb.strb[j] = chance(strb_pct);
      wb.last = (i == c.len);
      w_todo.push_back(wb);
    end
  endfunction

  // READ QUEUE MODELS
  bit rd_valid_e[2][QD];
  bit rd_drained_e[2][QD];
  logic [31:0] rd_block_e[2][QD];
  longint rd_done_at[2][QD];
  int drain_pending_entry[2];
  bit drain_pending[2];
  int stat_beats;
  longint first_beat_cycle, last_beat_cycle;

  function automatic logic [1023:0] block_data(logic [31:0] block);
    logic [1023:0] d;
    for (int j = 0; j < 128; j++) d[j*8+:8] = mem_byte(block + j);
    return d;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < QD; e++) begin
        rd_valid_e[p][e]   = 0;
        rd_drained_e[p][e] = 0;
      end
    end
    exp_rd_chunks.delete();
    exp_beats.delete();
    aw_seen.delete();
    w_seen.delete();
    exp_wr_chunks.delete();
    exp_b.delete();
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    decerr_expected.delete();
    decerr_seen.delete();
    decerr_expected_total = 0;
    decerr_seen_total = 0;
    wr_got.delete();
    exp_wr_chunk_total = 0;
    wr_chunks_seen = 0;
    reads_sent = 0;
    reads_done = 0;
    writes_sent = 0;
    writes_done = 0;
    rd_chunks_seen = 0;
    rd_beats_seen = 0;
    stat_beats = 0;
  endtask

  // Monitors sample the values before the edge and drive new inputs with nonblocking writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_rd_ready <= '0;
      rq_wr_ready <= '0;
      rq_rd_done <= '0;
      rq_drain_grant <= '0;
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
    end else begin
      monitor_step();
    end
  end

  task automatic monitor_step();
    logic [2*QD-1:0] done_next;
    rd_chunk_t got, want;
    wr_chunk_t wgot, wwant;
    beat_t b;
    bexp_t be;
    cmd_t c;
    wbeat_t wb;
    int free_list[$];
    logic [1023:0] expect_data;

    // readies low before init
    if (!init_ready && (arready || awready || wready)) fail("ready while init_ready is low");

    // read queue accept
    if ($countones(axi_rd_valid & rq_rd_ready) > 1) fail("two read chunks in one clock");
    for (int p = 0; p < 2; p++) begin
      if (axi_rd_valid[p] && rq_rd_ready[p]) begin
        int e;
        e = int'(rq_rd_entry[p*EW+:EW]);
        if (rd_valid_e[p][e]) fail("read entry reused while valid");
        got.pc = p[0];
        got.bank = axi_rd_bank;
        got.row = axi_rd_row;
        got.chunk = axi_rd_chunk;
        got.mask = axi_rd_mask;
        if (exp_rd_chunks.size() == 0) fail("unexpected read chunk");
        else begin
          want = exp_rd_chunks.pop_front();
          if (got != want)
            fail($sformatf(
                 "read chunk pc%0d bank %h row %h chunk %0d mask %b, want pc%0d bank %h row %h chunk %0d mask %b",
                 got.pc,
                 got.bank,
                 got.row,
                 got.chunk,
                 got.mask,
                 want.pc,
                 want.bank,
                 want.row,
                 want.chunk,
                 want.mask
                 ));
        end
        rd_valid_e[p][e]   = 1;
        rd_drained_e[p][e] = 0;
        rd_block_e[p][e]   = unmap(p[0], axi_rd_bank, axi_rd_row, axi_rd_chunk);
        rd_done_at[p][e]   = cycle + $urandom_range(done_max, done_min);
        rd_chunks_seen++;
      end
    end

    // drain and free
    for (int p = 0; p < 2; p++) begin
      if (axi_drain_valid[p] && rq_drain_grant[p]) begin
        int e;
        e = int'(axi_drain_entry[p*EW+:EW]);
        if (!rd_valid_e[p][e] || !rq_rd_done[p*QD+e]) fail("drain of an entry that is not done");
        rd_drained_e[p][e] = 1;
        rq_drain_data[p*1024+:1024] <= block_data(rd_block_e[p][e]);
      end else begin
        rq_drain_data[p*1024+:1024] <= {32{32'hdeadbeef}};
      end
      if (axi_free_valid[p]) begin
        int e;
        e = int'(axi_free_entry[p*EW+:EW]);
        if (!rd_valid_e[p][e] || !rd_drained_e[p][e]) fail("free of an entry not drained");
        rd_valid_e[p][e] = 0;
      end
    end

    // write queue accept
    if ($countones(axi_wr_valid & rq_wr_ready) > 1) fail("two write chunks in one clock");
    for (int p = 0; p < 2; p++) begin
      if (axi_wr_valid[p] && rq_wr_ready[p]) begin
        wgot.pc = p[0];
        wgot.bank = axi_wr_bank;
        wgot.row = axi_wr_row;
        wgot.chunk = axi_wr_chunk;
        wgot.strb = axi_wr_strb;
        wgot.data = axi_wr_data;
        wgot.mask = axi_wr_mask;
        wr_got.push_back(wgot);
        wr_chunks_seen++;
      end
    end

    // R beats
    if (rvalid && rready) begin
      if (!exp_beats.exists(int'(rid)) || exp_beats[int'(rid)].size() == 0)
        fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
      else begin
        b = exp_beats[int'(rid)].pop_front();
        if (rlast != b.last) fail($sformatf("RLAST %0d on ID %0d, want %0d", rlast, rid, b.last));
        if (rresp != (b.err ? 2'd3 : 2'd0)) fail($sformatf("RRESP %0d on ID %0d", rresp, rid));
        if (!b.err) begin
          expect_data = block_data(b.block);
          for (int j = b.lo; j <= b.hi; j++) begin
            if (rdata[j*8+:8] != expect_data[j*8+:8]) begin
              fail($sformatf("R data ID %0d block %h byte %0d", rid, b.block, j));
              break;
            end
          end
        end
        if (b.last) reads_done++;
      end
      rd_beats_seen++;
      stat_beats++;
      if (stat_beats == 1) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
    end

    // AR
    if (arvalid && arready) begin
      c.id = arid;
      c.addr = araddr;
      c.len = arlen;
      c.size = arsize;
      c.burst = arburst;
      expect_read(c);
      reads_sent++;
    end

    // AW and W
    if (awvalid && awready) begin
      c.id = awid;
      c.addr = awaddr;
      c.len = awlen;
      c.size = awsize;
      c.burst = awburst;
      aw_seen.push_back(c);
      writes_sent++;
    end
    if (wvalid && wready) begin
      wb.data = wdata;
      wb.strb = wstrb;
      wb.last = wlast;
      w_seen.push_back(wb);
    end
    build_writes();
    while (wr_got.size() > 0 && exp_wr_chunks.size() > 0) begin
      wgot  = wr_got.pop_front();
      wwant = exp_wr_chunks.pop_front();
      for (int col = 0; col < 4; col++) wwant.mask[col] = |wwant.strb[col*32+:32];
      if (wgot.pc != wwant.pc || wgot.bank != wwant.bank || wgot.row != wwant.row ||
          wgot.chunk != wwant.chunk || wgot.mask != wwant.mask || wgot.strb != wwant.strb)
        fail($sformatf(
             "write chunk pc%0d bank %h row %h chunk %0d mask %b, want pc%0d bank %h row %h chunk %0d mask %b",
             wgot.pc,
             wgot.bank,
             wgot.row,
             wgot.chunk,
             wgot.mask,
             wwant.pc,
             wwant.bank,
             wwant.row,
             wwant.chunk,
             wwant.mask
             ));
      for (int j = 0; j < 128; j++) begin
        if (wwant.strb[j] && wgot.data[j*8+:8] != wwant.data[j*8+:8]) begin
          fail($sformatf("write data byte %0d", j));
          break;
        end
      end
    end

    // B
    if (bvalid && bready) begin
      if (exp_b.size() == 0) fail("unexpected B");
      else begin
        be = exp_b.pop_front();
        if (bid != be.id || bresp != be.resp)
          fail($sformatf("B id %0d resp %0d, want id %0d resp %0d", bid, bresp, be.id, be.resp));
        if (wr_chunks_seen < be.chunks_through)
          fail("B before every chunk of its burst was accepted");
      end
      writes_done++;
    end

    // decode error reports
    if (axi_decerr) begin
      decerr_seen[axi_decerr_addr]++;
      decerr_seen_total++;
    end

    // completions
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < QD; e++) begin
        done_next[p*QD+e] = rd_valid_e[p][e] && (cycle + 1 >= rd_done_at[p][e]);
      end
    end
    rq_rd_done <= done_next;

    // next queue inputs
    for (int p = 0; p < 2; p++) begin
      free_list.delete();
      for (int e = 0; e < QD; e++) if (!rd_valid_e[p][e]) free_list.push_back(e);
      if (free_list.size() > 0 && chance(rd_ready_pct)) begin
        rq_rd_ready[p] <= 1'b1;
        rq_rd_entry[p*EW+:EW] <= EW'(free_list[$urandom_range(free_list.size()-1)]);
      end else begin
        rq_rd_ready[p] <= 1'b0;
        rq_rd_entry[p*EW+:EW] <= EW'($urandom());
      end
      rq_wr_ready[p] <= chance(wr_ready_pct);
      rq_drain_grant[p] <= chance(grant_pct);
    end
    rready <= chance(rready_pct);
    bready <= chance(bready_pct);

    // next master requests; a shown request holds until its handshake
    if (!arvalid || arready) begin
      if (ar_todo.size() > 0 && chance(avalid_pct)) begin
        c = ar_todo.pop_front();
        arvalid <= 1'b1;
        arid <= c.id;
        araddr <= c.addr;
        arlen <= c.len;
        arsize <= c.size;
        arburst <= c.burst;
      end else begin
        arvalid <= 1'b0;
      end
    end
    if (!awvalid || awready) begin
      if (aw_todo.size() > 0 && chance(avalid_pct)) begin
        c = aw_todo.pop_front();
        awvalid <= 1'b1;
        awid <= c.id;
        awaddr <= c.addr;
        awlen <= c.len;
        awsize <= c.size;
        awburst <= c.burst;
      end else begin
        awvalid <= 1'b0;
      end
    end
    if (!wvalid || wready) begin
      if (w_todo.size() > 0 && chance(wvalid_pct)) begin
        wb = w_todo.pop_front();
        wvalid <= 1'b1;
        wdata  <= wb.data;
        wstrb  <= wb.strb;
        wlast  <= wb.last;
      end else begin
        wvalid <= 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.u_rob.link_valid_q && dut.u_rob.link_bypass) bypass_count++;
  end

  // STIMULUS HELPERS
  function automatic cmd_t random_cmd(int burst, int size, bit allow_err, int id_range);
    cmd_t c;
    int nb, beats, max_beats;
    logic [31:0] page_off;
    nb = 1 << size;
    c.id = IDW'($urandom_range(id_range - 1));
    c.size = size[2:0];
    c.burst = burst[1:0];
    c.addr = $urandom();
    c.addr[31:30] = (allow_err && chance(15)) ? 2'd3 : 2'($urandom_range(NUM_SIDS - 1));
    case (burst)
      0: c.len = 8'($urandom_range(15));
      1: begin
        page_off = c.addr & 32'hfff;
        max_beats = int'((32'h1000 - (page_off & ~(nb - 1))) / nb);
        beats = $urandom_range(chance(50) ? 4 : 256, 1);
        if (beats > max_beats) beats = max_beats;
        c.len = 8'(beats - 1);
        if (chance(30)) c.addr = c.addr & ~(nb - 1);
      end
      default: begin
        case ($urandom_range(
            3
        ))
          0: c.len = 8'd1;
          1: c.len = 8'd3;
          2: c.len = 8'd7;
          default: c.len = 8'd15;
        endcase
        c.addr = c.addr & ~(nb - 1);
      end
    endcase
    return c;
  endfunction

  task automatic do_reset(int clocks);
    rst_n = 1'b0;
    init_ready <= 1'b0;
    repeat (clocks) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    init_ready <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_knobs(int rq_pct, int grant, int r_pct, int b_pct, int w_pct, int a_pct,
                           int dmin, int dmax);
    rd_ready_pct = rq_pct;
    wr_ready_pct = rq_pct;
    grant_pct = grant;
    rready_pct = r_pct;
    bready_pct = b_pct;
    wvalid_pct = w_pct;
    avalid_pct = a_pct;
    done_min = dmin;
    done_max = dmax;
  endtask

  task automatic random_masks();
    mask_pc  = ROW_W'($urandom());
    mask_bg0 = ROW_W'($urandom());
    mask_bg1 = ROW_W'($urandom());
    mask_ba0 = ROW_W'($urandom());
    mask_ba1 = ROW_W'($urandom());
  endtask

  task automatic reset_masks();
    mask_pc  = 15'h0421;
    mask_bg0 = 15'h0842;
    mask_bg1 = 15'h1084;
    mask_ba0 = 15'h2108;
    mask_ba1 = 15'h4210;
  endtask

  // Wait for every queued request to finish, then check that nothing is left over.
  task automatic drain_all(int limit);
    int waited;
    waited = 0;
    while ((ar_todo.size() > 0 || aw_todo.size() > 0 || w_todo.size() > 0 ||
            reads_done < reads_sent || writes_done < writes_sent || arvalid || awvalid ||
            wvalid || decerr_seen_total < decerr_expected_total) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (waited >= limit)
      fail($sformatf(
           "hang: reads %0d/%0d writes %0d/%0d", reads_done, reads_sent, writes_done, writes_sent));
    if (exp_rd_chunks.size() != 0) fail("read chunks missing");
    if (exp_wr_chunks.size() != 0) fail("write chunks missing");
    if (exp_b.size() != 0) fail("B missing");
    if (decerr_seen != decerr_expected)
      fail($sformatf("DECERR reports %0d, want %0d", decerr_seen_total, decerr_expected_total));
    if (wr_got.size() != 0) fail("write chunks not expected");
    foreach (exp_beats[id]) if (exp_beats[id].size() != 0) fail("R beats missing");
  endtask

  task automatic report(string name);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %s", name, fail_reason);
    total_errors += errors;
    errors = 0;
    fail_reason = "";
  endtask

  // TESTS
  task automatic test_split_read();
    cmd_t c;
    do_reset(5);
    set_knobs(70, 80, 70, 70, 80, 80, 1, 30);
    reset_masks();
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size < 8; size++) begin
        for (int n = 0; n < 12; n++) begin
          c = random_cmd(burst, size, 0, 4);
          ar_todo.push_back(c);
        end
      end
    end
    drain_all(200000);
    if (reads_sent != 3 * 8 * 12) fail("not every read was sent");
    report("split_read");
  endtask

  task automatic test_split_write();
    cmd_t c;
    do_reset(5);
    set_knobs(70, 80, 70, 70, 80, 80, 1, 30);
    reset_masks();
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size < 8; size++) begin
        for (int n = 0; n < 12; n++) begin
          c = random_cmd(burst, size, 0, 4);
          queue_write(c, (n % 4 == 0) ? 100 : (n % 4 == 1) ? 3 : 60);
        end
      end
    end
    drain_all(200000);
    if (writes_sent != 3 * 8 * 12) fail("not every write was sent");
    report("split_write");
  endtask

  task automatic test_map_hash();
    cmd_t c;
    for (int round = 0; round < 4; round++) begin
      do_reset(3);
      set_knobs(90, 100, 100, 100, 100, 100, 1, 10);
      random_masks();
      for (int n = 0; n < 150; n++) begin
        c = random_cmd(1, 7, 0, 8);
        if (n % 2 == 0) ar_todo.push_back(c);
        else queue_write(c, 100);
      end
      drain_all(100000);
    end
    report("map_hash");
  endtask

  task automatic test_decerr();
    cmd_t c;
    do_reset(3);
    set_knobs(80, 90, 80, 80, 90, 90, 1, 40);
    reset_masks();
    for (int n = 0; n < 300; n++) begin
      c = random_cmd($urandom_range(2), $urandom_range(7), 1, 3);
      if (n % 3 == 0) c.addr[31:30] = 2'd3;
      if (n % 2 == 0) ar_todo.push_back(c);
      else queue_write(c, 70);
    end
    drain_all(200000);
    report("decerr");
  endtask

  task automatic test_order();
    cmd_t c;
    do_reset(3);
    set_knobs(60, 70, 60, 60, 70, 70, 1, 120);
    random_masks();
    for (int n = 0; n < 1500; n++) begin
      c = random_cmd($urandom_range(2), $urandom_range(7), 1, 6);
      if (n % 3 != 0) ar_todo.push_back(c);
      else queue_write(c, 80);
    end
    drain_all(500000);
    report("order");
  endtask

  task automatic test_limits();
    cmd_t c;
    int peak_reads, peak_writes, cur;
    do_reset(3);
    set_knobs(100, 100, 0, 0, 100, 100, 1, 5);
    reset_masks();
    for (int n = 0; n < 200; n++) begin
      c = random_cmd(1, 7, 0, 16);
      c.len = 0;
      ar_todo.push_back(c);
      queue_write(c, 100);
    end
    peak_reads  = 0;
    peak_writes = 0;
    repeat (2000) begin
      @(posedge clk);
      cur = reads_sent - reads_done;
      if (cur > peak_reads) peak_reads = cur;
      cur = writes_sent - writes_done;
      if (cur > peak_writes) peak_writes = cur;
    end
    if (peak_reads != 128) fail($sformatf("reads outstanding peaked at %0d", peak_reads));
    if (peak_writes != 64) fail($sformatf("writes outstanding peaked at %0d", peak_writes));
    set_knobs(100, 100, 50, 50, 100, 100, 1, 5);
    drain_all(100000);
    report("limits");
  endtask

  task automatic test_stream(bit single_id);
    cmd_t c;
    real  rate;
    do_reset(3);
    set_knobs(100, 100, 100, 100, 100, 100, 8, 8);
    reset_masks();
    for (int n = 0; n < 2000; n++) begin
      c.id = single_id ? 8'd5 : IDW'(n % 16);
      c.addr = 32'h1000_0000 + n * (single_id ? 1024 : 128);
      c.len = single_id ? 8'd7 : 8'd0;
      c.size = 3'd7;
      c.burst = 2'd1;
      if (!single_id || n < 250) ar_todo.push_back(c);
    end
    drain_all(100000);
    rate = real'(stat_beats) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("  read stream%s: %0d beats, %0.3f beats per clock", single_id ? " (one ID)" : "",
             stat_beats, rate);
    if (rate < 0.98) fail($sformatf("read stream rate %0.3f", rate));
    report(single_id ? "stream_read_one_id" : "stream_read");
  endtask

  task automatic test_stream_write();
    cmd_t c;
    longint first_w, last_w;
    int  beats;
    real rate;
    do_reset(3);
    set_knobs(100, 100, 100, 100, 100, 100, 8, 8);
    reset_masks();
    for (int n = 0; n < 2000; n++) begin
      c.id = IDW'(n % 16);
      c.addr = 32'h2000_0000 + n * 128;
      c.len = 8'd0;
      c.size = 3'd7;
      c.burst = 2'd1;
      queue_write(c, 100);
    end
    beats = 0;
    while (beats < 2000) begin
      @(posedge clk);
      if (wvalid && wready) begin
        if (beats == 0) first_w = cycle;
        last_w = cycle;
        beats++;
      end
    end
    drain_all(100000);
    rate = real'(beats) / real'(last_w - first_w + 1);
    $display("  write stream: %0d beats, %0.3f beats per clock", beats, rate);
    if (rate < 0.98) fail($sformatf("write stream rate %0.3f", rate));
    report("stream_write");
  endtask

  // An ID's only chunk leaves its list in the clock its next chunk links behind it.
  task automatic test_o5();
    cmd_t c;
    int   bypasses;
    do_reset(3);
    // a fixed completion delay lets one of the gaps line the link up with the pick
    set_knobs(100, 100, 100, 100, 100, 100, 10, 10);
    reset_masks();
    bypasses = bypass_count;
    for (int gap = 0; gap < 24; gap++) begin
      c.id = 8'd9;
      c.addr = 32'h0400_0000 + gap * 256;
      c.len = 8'd0;
      c.size = 3'd7;
      c.burst = 2'd1;
      ar_todo.push_back(c);
      while (ar_todo.size() != 0 || arvalid) @(posedge clk);
      repeat (gap) @(posedge clk);
      c.addr = c.addr + 128;
      ar_todo.push_back(c);
      drain_all(2000);
    end
    bypasses = bypass_count - bypasses;
    $display("  link-and-release bypasses: %0d", bypasses);
    if (bypasses == 0) fail("the bypass case was never reached");
    report("o5_bypass");
  endtask

  task automatic test_reset();
    cmd_t c;
    do_reset(3);
    set_knobs(70, 80, 70, 70, 80, 80, 1, 40);
    random_masks();
    for (int n = 0; n < 400; n++) begin
      c = random_cmd($urandom_range(2), $urandom_range(7), 1, 8);
      if (n % 2 == 0) ar_todo.push_back(c);
      else queue_write(c, 80);
    end
    repeat (700) @(posedge clk);
    // reset in mid-traffic, then a read and a write shown in the first clock after it
    do_reset(2);
    c.id = 8'd3;
    c.addr = 32'h0001_2340;
    c.len = 8'd3;
    c.size = 3'd5;
    c.burst = 2'd1;
    ar_todo.push_back(c);
    queue_write(c, 100);
    drain_all(10000);
    report("reset_mid_traffic");
  endtask

  task automatic test_init_gate();
    cmd_t c;
    do_reset(3);
    init_ready <= 1'b0;
    set_knobs(100, 100, 100, 100, 100, 100, 1, 5);
    reset_masks();
    for (int n = 0; n < 8; n++) begin
      c = random_cmd(1, 6, 0, 4);
      ar_todo.push_back(c);
      queue_write(c, 100);
    end
    repeat (50) @(posedge clk);
    if (reads_sent != 0 || writes_sent != 0 || w_seen.size() != 0)
      fail("a transfer was accepted while init_ready was low");
    init_ready <= 1'b1;
    drain_all(10000);
    report("init_gate");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_masks();
    test_init_gate();
    test_split_read();
    test_split_write();
    test_map_hash();
    test_decerr();
    test_order();
    test_limits();
    test_stream(0);
    test_stream(1);
    test_stream_write();
    test_o5();
    test_reset();
    if (total_errors != 0) $fatal(1, "%0d errors", total_errors);
    $display("ALL PASS");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "FAIL timeout");
  end

endmodule
