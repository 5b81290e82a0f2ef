// Unit testbench of rsd_rq and rsd_rq_buf with a scheduler, PHY, drain and RMW agent and a shadow-memory model.

module tb_rq;

  `include "rsd_defs.vh"

  parameter int QUEUE_DEPTH = 8;
  parameter int NUM_BANKS = 16;
  parameter int ROW_W = 15;

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int COLS = RSD_CHUNK_COLS;
  localparam int SLOTS = RSD_NUM_SLOTS;
  localparam int DATA_W = RSD_COL_DATA_W;
  localparam int RD_LATENCY = RSD_PHY_RD_LAT_MIN + 2;
  localparam int WATCHDOG = 20000;

  typedef logic [DATA_W-1:0] col_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic axi_rd_valid;
  logic [RSD_BANK_W-1:0] axi_rd_bank;
  logic [ROW_W-1:0] axi_rd_row;
  logic [RSD_CHUNK_W-1:0] axi_rd_chunk;
  logic [COLS-1:0] axi_rd_mask;
  wire rq_rd_ready;
  wire [ENTRY_W-1:0] rq_rd_entry;
  logic axi_wr_valid;
  logic [RSD_BANK_W-1:0] axi_wr_bank;
  logic [ROW_W-1:0] axi_wr_row;
  logic [RSD_CHUNK_W-1:0] axi_wr_chunk;
  logic [COLS-1:0] axi_wr_mask;
  logic [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  logic [RSD_AXI_DATA_W-1:0] axi_wr_data;
  wire rq_wr_ready;
  wire [QUEUE_DEPTH-1:0] rq_rd_done;
  logic axi_drain_valid;
  logic [ENTRY_W-1:0] axi_drain_entry;
  wire rq_drain_grant;
  wire [RSD_AXI_DATA_W-1:0] rq_drain_data;
  logic axi_free_valid;
  logic [ENTRY_W-1:0] axi_free_entry;
  logic rmw_alloc_valid;
  logic [ENTRY_W-1:0] rmw_alloc_wentry;
  wire rq_rmw_ready;
  wire [ENTRY_W-1:0] rq_rmw_rentry;
  wire [QUEUE_DEPTH-1:0] rq_rmw_done;
  logic rmw_copy_valid;
  logic [ENTRY_W-1:0] rmw_copy_rentry;
  logic [ENTRY_W-1:0] rmw_copy_wentry;
  wire [QUEUE_DEPTH-1:0] rq_wr_part;
  logic [ENTRY_W:0] cfg_rmw_reserve;
  logic [RSD_AGE_W-1:0] cfg_urgent_age;
  logic [RSD_AGE_W-1:0] cfg_age_cap;
  logic pc_age_hold;
  logic [NUM_BANKS-1:0] bk_open;
  logic [NUM_BANKS*ROW_W-1:0] bk_row;
  wire [QUEUE_DEPTH*COLS-1:0] rq_rd_pend;
  wire [QUEUE_DEPTH*COLS-1:0] rq_rd_issue;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;
  wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  wire [QUEUE_DEPTH-1:0] rq_rd_rmw;
  wire [QUEUE_DEPTH*COLS-1:0] rq_wr_pend;
  wire [QUEUE_DEPTH*COLS-1:0] rq_wr_issue;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  wire [COLS-1:0] rq_hold_pos;
  logic sc_row_valid;
  logic [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  logic [RSD_BANK_W-1:0] sc_row_bank;
  logic [ROW_W-1:0] sc_row_row;
  logic [SLOTS-1:0] sc_col_valid;
  logic [SLOTS-1:0] sc_col_write;
  logic [SLOTS-1:0] sc_col_ap;
  logic [SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  logic [SLOTS*ENTRY_W-1:0] sc_col_entry;
  logic [SLOTS*RSD_POS_W-1:0] sc_col_pos;
  wire [SLOTS-1:0] rq_wdata_valid;
  wire [SLOTS*DATA_W-1:0] rq_wdata;
  logic [SLOTS-1:0] phy_rdata_valid;
  logic [SLOTS*DATA_W-1:0] phy_rdata;
  wire rq_quiet;
  wire rq_age_err;
  wire [7:0] rq_stat_forward;
  wire rq_stat_merge;
  wire rq_axi_wr_en;
  wire rq_axi_wr_new;
  wire [ENTRY_W-1:0] rq_axi_wr_entry;
  wire [COLS-1:0] rq_rmw_copy_mask;
  wire [SLOTS-1:0] rq_ret_valid;
  wire [SLOTS*ENTRY_W-1:0] rq_ret_entry;
  wire [SLOTS*RSD_POS_W-1:0] rq_ret_pos;
  wire [COLS-1:0] rq_copy_rbuf_wr_en;
  wire [COLS*ENTRY_W-1:0] rq_copy_rbuf_wr_addr;
  wire [COLS*DATA_W-1:0] rq_copy_rbuf_wr_data;
  wire [COLS-1:0] rq_copy_wbuf_rd_en;
  wire [COLS*ENTRY_W-1:0] rq_copy_wbuf_rd_addr;
  wire rq_buf_fill_valid;
  wire [ENTRY_W-1:0] rq_buf_fill_wentry;
  wire [ENTRY_W-1:0] rq_buf_fill_rentry;
  wire [COLS-1:0] rq_buf_fill_mask;
  wire [COLS-1:0] rq_buf_rbuf_busy;
  wire [COLS-1:0] rq_buf_wbuf_busy;
  wire [COLS*DATA_W-1:0] rq_buf_wbuf_data;
  wire rq_buf_wdata_owed;

  rsd_rq #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) dut (
      .*
  );

  // The data buffers sit beside rsd_rq in rsd_pc, and are wired here as there.
  rsd_rq_buf #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .axi_wr_en(rq_axi_wr_en),
      .axi_wr_new(rq_axi_wr_new),
      .axi_wr_entry(rq_axi_wr_entry),
      .axi_wr_strb(axi_wr_strb),
      .axi_wr_data(axi_wr_data),
      .rmw_copy_valid(rmw_copy_valid),
      .rmw_copy_rentry(rmw_copy_rentry),
      .rmw_copy_wentry(rmw_copy_wentry),
      .rmw_copy_mask(rq_rmw_copy_mask),
      .fill_valid(rq_buf_fill_valid),
      .fill_wentry(rq_buf_fill_wentry),
      .fill_rentry(rq_buf_fill_rentry),
      .fill_mask(rq_buf_fill_mask),
      .axi_drain_valid(axi_drain_valid),
      .axi_drain_entry(axi_drain_entry),
      .rq_drain_grant(rq_drain_grant),
      .rq_drain_data(rq_drain_data),
      .ret_valid(rq_ret_valid),
      .ret_entry(rq_ret_entry),
      .ret_pos(rq_ret_pos),
      .phy_rdata(phy_rdata),
      .rbuf_busy(rq_buf_rbuf_busy),
      .copy_rbuf_wr_en(rq_copy_rbuf_wr_en),
      .copy_rbuf_wr_addr(rq_copy_rbuf_wr_addr),
      .copy_rbuf_wr_data(rq_copy_rbuf_wr_data),
      .copy_wbuf_rd_en(rq_copy_wbuf_rd_en),
      .copy_wbuf_rd_addr(rq_copy_wbuf_rd_addr),
      .wbuf_busy(rq_buf_wbuf_busy),
      .wbuf_data(rq_buf_wbuf_data),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .rq_wdata_valid(rq_wdata_valid),
      .rq_wdata(rq_wdata),
      .wdata_owed(rq_buf_wdata_owed)
  );

  // rsd_pc carries this checker by bind.
  rsd_rq_request_checker #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_request_checker (
      .clk(clk),
      .rst_n(rst_n),
      .axi_drain_valid(axi_drain_valid),
      .axi_drain_entry(axi_drain_entry),
      .rq_rd_done(rq_rd_done),
      .rmw_copy_valid(rmw_copy_valid),
      .rmw_copy_rentry(rmw_copy_rentry),
      .rmw_copy_wentry(rmw_copy_wentry),
      .rq_rmw_done(rq_rmw_done),
      .wr_valid(dut.wr_valid),
      .wr_rmw_open(dut.u_wrent.rmw_open_q)
  );

  // TEST CONTROL
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cyc = 0;
  longint max_cycles = 400000;
  longint last_progress = 0;
  bit sched_rd_en = 1'b1;
  bit sched_wr_en = 1'b1;
  bit rmw_en = 1'b1;
  bit drain_en = 1'b1;
  bit write_first = 1'b0;
  bit greedy = 1'b0;  // grant every issuable column, position 0 and the newest entry first
  int write_pct = 50;
  int row_cmd_pct = 10;
  int hold_seen = 0;
  bit age_err_allowed = 1'b0;
  bit age_hold_random = 1'b0;  // toggle the age hold at random every clock
  bit age_err_q = 1'b0;
  logic [QUEUE_DEPTH-1:0] rd_urgent_q = '0;
  logic [QUEUE_DEPTH-1:0] wr_urgent_q = '0;
  int age_err_rises = 0;
  int urgent_rises = 0;
  int merge_seen = 0;
  int forward_seen = 0;
  int rmw_seen = 0;
  int reads_accepted = 0;
  int reads_drained = 0;
  int writes_accepted = 0;
  bit drain_slow = 1'b0;  // drain in about one clock of eight
  bit order_check = 1'b0;  // every write chunk of the test has its own chunk address

  // RMW READ ORDER
  // With order_check set, a partial write chunk is owed an RMW read until one is allocated for its
  // chunk address, and no read may be accepted while one is owed.
  bit rmw_owed[longint];
  longint rd_accept_cycle[QUEUE_DEPTH];
  longint wr_accept_cycle = -1;
  longint rd_offer_cycle = 0;  // first clock the current chunk is offered (streams only)
  longint wr_offer_cycle = 0;
  int rd_wait_worst = 0;  // clocks from offer to acceptance
  int wr_wait_worst = 0;
  longint rmw_take_cycle[QUEUE_DEPTH];
  int rmw_take_wentry[QUEUE_DEPTH];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s", cyc, msg);
  endfunction

  // ADDRESS KEYS AND MEMORY IMAGES
  function automatic int col_key(int bank, int row, int chunk, int pos);
    return (((bank * (1 << ROW_W) + row) * 8 + chunk) * 4) + pos;
  endfunction

  function automatic col_t init_col(int key);
    col_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = (key * 32'h9e37_79b9) ^ (word * 32'h0101_0101) ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  col_t shadow[int];  // newest accepted write in acceptance order
  col_t versions[int][$];  // every accepted version of a column
  int last_version[int];  // newest version seen on the PHY
  col_t dram_hist[int][$];  // WR data in command order
  int dram_filled[int];

  function automatic longint chunk_key(int bank, int row, int chunk);
    return (longint'(bank) * (1 << ROW_W) + row) * 8 + chunk;
  endfunction

  function automatic col_t shadow_get(int key);
    if (shadow.exists(key)) return shadow[key];
    return init_col(key);
  endfunction

  // REQUEST STREAMS
  typedef struct {
    bit write;
    int bank;
    int row;
    int chunk;
    logic [COLS-1:0] mask;
    logic [RSD_AXI_STRB_W-1:0] strb;
    logic [RSD_AXI_DATA_W-1:0] data;
  } request_t;

  request_t ordered_q[$];  // directed tests, accepted strictly in order
  request_t rd_q[$];
  request_t wr_q[$];
  bit ordered_mode = 1'b0;
  bit rd_busy = 1'b0;
  bit wr_busy = 1'b0;
  request_t rd_cur;
  request_t wr_cur;

  function automatic request_t make_read(int bank, int row, int chunk, logic [COLS-1:0] mask);
    request_t request;
    request.write = 1'b0;
    request.bank  = bank;
    request.row   = row;
    request.chunk = chunk;
    request.mask  = mask;
    request.strb  = '0;
    request.data  = '0;
    return request;
  endfunction

  // Strobe codes per column: 0 none, 1 whole, 2 low half, 3 high half, 4 random bytes.
  function automatic request_t make_write(int bank, int row, int chunk, int code0, int code1,
                                          int code2, int code3);
    request_t request;
    int code[COLS];
    code[0] = code0;
    code[1] = code1;
    code[2] = code2;
    code[3] = code3;
    request.write = 1'b1;
    request.bank = bank;
    request.row = row;
    request.chunk = chunk;
    request.mask = '0;
    request.strb = '0;
    for (int word = 0; word < RSD_AXI_DATA_W / 32; word++) request.data[word*32+:32] = $urandom;
    for (int column = 0; column < COLS; column++) begin
      logic [RSD_COL_BYTES-1:0] bytes;
      case (code[column])
        1: bytes = '1;
        2: bytes = {{(RSD_COL_BYTES / 2) {1'b0}}, {(RSD_COL_BYTES / 2) {1'b1}}};
        3: bytes = {{(RSD_COL_BYTES / 2) {1'b1}}, {(RSD_COL_BYTES / 2) {1'b0}}};
        4: begin
          bytes = $urandom;
          if (bytes == '0) bytes[0] = 1'b1;
        end
        default: bytes = '0;
      endcase
      request.strb[column*RSD_COL_BYTES+:RSD_COL_BYTES] = bytes;
      request.mask[column] = |bytes;
    end
    return request;
  endfunction

  // Small address space so that requests meet on columns.
  int space_banks = 4;
  int space_rows = 2;
  int space_chunks = 2;
  int partial_pct = 20;

  function automatic request_t random_request(bit write);
    int bank = $urandom_range(space_banks - 1);
    int row = $urandom_range(space_rows - 1);
    int chunk = $urandom_range(space_chunks - 1);
    if (write) begin
      int code[COLS];
      bit any = 1'b0;
      for (int column = 0; column < COLS; column++) begin
        int draw = $urandom_range(99);
        code[column] = (draw < 40) ? 0 : (draw < 100 - partial_pct) ? 1 : $urandom_range(4, 2);
        any |= code[column] != 0;
      end
      if (!any) code[$urandom_range(COLS-1)] = 1;
      return make_write(bank, row, chunk, code[0], code[1], code[2], code[3]);
    end else begin
      logic [COLS-1:0] mask = $urandom_range(15, 1);
      return make_read(bank, row, chunk, mask);
    end
  endfunction

  // READ ENTRY TRACKING
  bit rd_tracked[QUEUE_DEPTH];
  logic [COLS-1:0] rd_mask_t[QUEUE_DEPTH];
  col_t rd_expect[QUEUE_DEPTH][COLS];
  int rd_bank_t[QUEUE_DEPTH];
  int rd_row_t[QUEUE_DEPTH];
  int rd_chunk_t[QUEUE_DEPTH];

  // RMW AGENT STATE
  bit rmw_map_valid[QUEUE_DEPTH];
  int rmw_map_wentry[QUEUE_DEPTH];

  // BANK MODEL
  bit bank_open_q[NUM_BANKS];
  int bank_row_q[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic open;
      logic [ROW_W-1:0] row;
      open = bank_open_q[bank];
      row  = bank_row_q[bank][ROW_W-1:0];
      if (sc_row_valid && sc_row_bank == bank) begin
        if (sc_row_cmd == RSD_CMD_ACT) begin
          open = 1'b1;
          row  = sc_row_row;
        end else if (sc_row_cmd == RSD_CMD_PRE || sc_row_cmd == RSD_CMD_REFPB) begin
          open = 1'b0;
        end
      end
      if (sc_row_valid && (sc_row_cmd == RSD_CMD_PREA || sc_row_cmd == RSD_CMD_REFAB)) open = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (sc_col_valid[slot] && sc_col_ap[slot] && sc_col_bank[slot*RSD_BANK_W+:RSD_BANK_W] == bank)
          open = 1'b0;
      end
      bk_open[bank] = open;
      bk_row[bank*ROW_W+:ROW_W] = row;
    end
  end

  // PHY RETURN AND WRITE DATA QUEUES
  typedef struct {
    longint due;
    logic [SLOTS-1:0] valid;
    int key[SLOTS];
    int index[SLOTS];
  } ret_t;
  ret_t ret_q[$];

  typedef struct {
    longint due;
    logic [SLOTS-1:0] valid;
    int key[SLOTS];
    int index[SLOTS];
  } wdata_t;
  wdata_t wdata_q[$];

  // DRAIN STATE
  bit draining[QUEUE_DEPTH];
  bit drain_grant_valid = 1'b0;
  int drain_grant_entry;
  bit drain_data_valid = 1'b0;
  int drain_data_entry;

  // Grants on the port this clock, so they are not granted twice.
  logic [SLOTS-1:0] port_valid;
  logic [SLOTS-1:0] port_write;
  int port_entry[SLOTS];
  int port_pos[SLOTS];

  // MAIN AGENT
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rd_valid <= 1'b0;
      axi_wr_valid <= 1'b0;
      axi_drain_valid <= 1'b0;
      axi_free_valid <= 1'b0;
      rmw_alloc_valid <= 1'b0;
      rmw_copy_valid <= 1'b0;
      sc_row_valid <= 1'b0;
      sc_col_valid <= '0;
      phy_rdata_valid <= '0;
      port_valid = '0;
    end else begin
      cyc++;

      // WRITE DATA ON THE PHY
      begin
        automatic logic [SLOTS-1:0] expect_valid = '0;
        automatic wdata_t item;
        if (wdata_q.size() > 0 && wdata_q[0].due == cyc) begin
          item = wdata_q.pop_front();
          expect_valid = item.valid;
        end
        if (rq_wdata_valid != expect_valid) begin
          fail($sformatf("write data valid %b, expected %b", rq_wdata_valid, expect_valid));
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (expect_valid[slot]) begin
            automatic int   key = item.key[slot];
            automatic col_t data = rq_wdata[slot*DATA_W+:DATA_W];
            automatic int   found = -1;
            dram_hist[key][item.index[slot]] = data;
            for (
                int version = last_version.exists(key) ? last_version[key] + 1 : 0;
                version < versions[key].size();
                version++
            ) begin
              if (versions[key][version] == data) begin
                found = version;
                break;
              end
            end
            if (found < 0)
              fail($sformatf("WR data of column %h matches no newer accepted version", key));
            else last_version[key] = found;
          end
        end
      end

      // ACCEPTED REQUESTS, WRITE BEFORE READ
      if (axi_wr_valid && rq_wr_ready) begin
        writes_accepted++;
        last_progress = cyc;
        wr_accept_cycle = cyc;
        if (cyc - wr_offer_cycle > wr_wait_worst) wr_wait_worst = int'(cyc - wr_offer_cycle);
        if (order_check) begin
          for (int column = 0; column < COLS; column++) begin
            if (wr_cur.mask[column] && !(&wr_cur.strb[column*RSD_COL_BYTES+:RSD_COL_BYTES]))
              rmw_owed[chunk_key(wr_cur.bank, wr_cur.row, wr_cur.chunk)] = 1'b1;
          end
        end
        for (int column = 0; column < COLS; column++) begin
          if (wr_cur.mask[column]) begin
            automatic int   key = col_key(wr_cur.bank, wr_cur.row, wr_cur.chunk, column);
            automatic col_t value = shadow_get(key);
            for (int byte_index = 0; byte_index < RSD_COL_BYTES; byte_index++) begin
              if (wr_cur.strb[column*RSD_COL_BYTES+byte_index]) begin
                value[byte_index*8+:8] = wr_cur.data[column*DATA_W+byte_index*8+:8];
              end
            end
            shadow[key] = value;
            versions[key].push_back(value);
          end
        end
        wr_busy = 1'b0;
      end
      if (axi_rd_valid && rq_rd_ready) begin
        automatic int entry = rq_rd_entry;
        reads_accepted++;
        last_progress = cyc;
        if (rd_tracked[entry]) fail($sformatf("read entry %0d allocated twice", entry));
        if (rmw_owed.size() > 0) fail($sformatf("read entry %0d accepted while an RMW read is owed", entry));
        rd_accept_cycle[entry] = cyc;
        if (cyc - rd_offer_cycle > rd_wait_worst) rd_wait_worst = int'(cyc - rd_offer_cycle);
        rd_tracked[entry] = 1'b1;
        rd_mask_t[entry]  = rd_cur.mask;
        rd_bank_t[entry]  = rd_cur.bank;
        rd_row_t[entry]   = rd_cur.row;
        rd_chunk_t[entry] = rd_cur.chunk;
        for (int column = 0; column < COLS; column++) begin
          rd_expect[entry][column] =
              shadow_get(col_key(rd_cur.bank, rd_cur.row, rd_cur.chunk, column));
        end
        rd_busy = 1'b0;
      end

      // ROW-HIT CHECK
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (rd_tracked[entry] && !(axi_rd_valid && rq_rd_ready && rq_rd_entry == entry)) begin
          automatic
          bit
          expect_hit = bank_open_q[rd_bank_t[entry]] && (bank_row_q[rd_bank_t[entry]] == rd_row_t[entry]);
          if (rq_rd_hit[entry] != expect_hit)
            fail($sformatf("read entry %0d hit %b, expected %b", entry, rq_rd_hit[entry], expect_hit
                 ));
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_open_q[bank] = bk_open[bank];
        bank_row_q[bank]  = bk_row[bank*ROW_W+:ROW_W];
      end

      // DRAIN, CHECK AND FREE
      // One drain per clock: grant seen one clock later, data the clock after.
      axi_free_valid <= 1'b0;
      if (drain_data_valid) begin
        for (int column = 0; column < COLS; column++) begin
          if (rd_mask_t[drain_data_entry][column] &&
              rq_drain_data[column*DATA_W+:DATA_W] !== rd_expect[drain_data_entry][column]) begin
            fail($sformatf(
                 "read entry %0d column %0d returned %h, expected %h",
                 drain_data_entry,
                 column,
                 rq_drain_data[column*DATA_W+:DATA_W],
                 rd_expect[drain_data_entry][column]
                 ));
          end
        end
        axi_free_valid <= 1'b1;
        axi_free_entry <= drain_data_entry[ENTRY_W-1:0];
        rd_tracked[drain_data_entry] = 1'b0;
        draining[drain_data_entry]   = 1'b0;
        reads_drained++;
        last_progress = cyc;
      end
      drain_data_valid = 1'b0;
      if (drain_grant_valid) begin
        if (rq_drain_grant) begin
          drain_data_valid = 1'b1;
          drain_data_entry = drain_grant_entry;
        end else begin
          draining[drain_grant_entry] = 1'b0;
        end
      end
      drain_grant_valid = 1'b0;
      axi_drain_valid <= 1'b0;
      if (drain_en && (greedy || $urandom_range(3) != 0) && (!drain_slow || $urandom_range(7) == 0)) begin
        automatic int pick = -1;
        automatic int start = greedy ? 0 : $urandom_range(QUEUE_DEPTH - 1);
        for (int offset = 0; offset < QUEUE_DEPTH; offset++) begin
          automatic int entry = (start + offset) % QUEUE_DEPTH;
          if (rq_rd_done[entry] && rd_tracked[entry] && !draining[entry]) begin
            pick = entry;
            break;
          end
        end
        if (pick >= 0) begin
          axi_drain_valid <= 1'b1;
          axi_drain_entry <= pick[ENTRY_W-1:0];
          draining[pick] = 1'b1;
          drain_grant_valid = 1'b1;
          drain_grant_entry = pick;
        end
      end

      // RMW AGENT
      if (rmw_alloc_valid && rq_rmw_ready) begin
        rmw_map_valid[rq_rmw_rentry]  = 1'b1;
        rmw_map_wentry[rq_rmw_rentry] = rmw_alloc_wentry;
        rmw_take_cycle[rq_rmw_rentry] = cyc;
        rmw_take_wentry[rq_rmw_rentry] = rmw_alloc_wentry;
        rmw_seen++;
        rmw_owed.delete(chunk_key(rq_wr_bank[rmw_alloc_wentry*RSD_BANK_W+:RSD_BANK_W],
                                  rq_wr_row[rmw_alloc_wentry*ROW_W+:ROW_W],
                                  rq_wr_chunk[rmw_alloc_wentry*RSD_CHUNK_W+:RSD_CHUNK_W]));
      end
      rmw_copy_valid <= 1'b0;
      begin
        automatic int copy = -1;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (copy < 0 && rmw_map_valid[entry] && rq_rmw_done[entry]) copy = entry;
        end
        if (copy >= 0) begin
          rmw_copy_valid  <= 1'b1;
          rmw_copy_rentry <= copy[ENTRY_W-1:0];
          rmw_copy_wentry <= rmw_map_wentry[copy][ENTRY_W-1:0];
          rmw_map_valid[copy] = 1'b0;
        end
      end
      // The write taken this clock still shows as partial, so it is left out of the next pick on
      // both sides of the age compare, as rsd_rmw does.
      rmw_alloc_valid <= 1'b0;
      if (rmw_en) begin
        automatic int oldest = -1;
        automatic logic [QUEUE_DEPTH-1:0] candidate = rq_wr_part;
        if (rmw_alloc_valid && rq_rmw_ready) candidate[rmw_alloc_wentry] = 1'b0;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          automatic bit is_oldest = candidate[entry];
          for (int other = 0; other < QUEUE_DEPTH; other++) begin
            if (other != entry && candidate[other] && rq_wr_older[entry*QUEUE_DEPTH+other])
              is_oldest = 1'b0;
          end
          if (is_oldest && oldest < 0) oldest = entry;
        end
        if (oldest >= 0) begin
          rmw_alloc_valid  <= 1'b1;
          rmw_alloc_wentry <= oldest[ENTRY_W-1:0];
        end
      end

      // SCHEDULER
      begin
        automatic logic [SLOTS-1:0] grant_valid = '0;
        automatic logic grant_write;
        automatic int grant_entry[SLOTS];
        automatic int grant_pos[SLOTS];
        automatic int count = 0;
        automatic bit rd_any = |rq_rd_issue;
        automatic bit wr_any = |rq_wr_issue;
        automatic logic [COLS-1:0] used_pos = rq_hold_pos;
        if (rq_hold_pos != '0) hold_seen++;
        if (!sched_rd_en) rd_any = 1'b0;
        if (!sched_wr_en) wr_any = 1'b0;
        grant_write = wr_any && (!rd_any || write_first || $urandom_range(99) < write_pct);
        if (rd_any || wr_any) begin
          automatic int start = greedy ? 0 : $urandom_range(QUEUE_DEPTH * COLS - 1);
          for (int offset = 0; offset < QUEUE_DEPTH * COLS && count < SLOTS; offset++) begin
            automatic int order = (start + offset) % (QUEUE_DEPTH * COLS);
            automatic int entry = greedy ? QUEUE_DEPTH - 1 - order % QUEUE_DEPTH : order / COLS;
            automatic int pos = greedy ? order / QUEUE_DEPTH : order % COLS;
            automatic int index = entry * COLS + pos;
            automatic bit on_port = 1'b0;
            automatic bit issuable = grant_write ? rq_wr_issue[index] : rq_rd_issue[index];
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (port_valid[slot] && port_write[slot] == grant_write && port_entry[slot] == entry &&
                  port_pos[slot] == pos)
                on_port = 1'b1;
            end
            if (issuable && !on_port && !used_pos[pos] && (greedy || $urandom_range(3) != 0)) begin
              grant_valid[count] = 1'b1;
              grant_entry[count] = entry;
              grant_pos[count] = pos;
              used_pos[pos] = 1'b1;
              count++;
            end
          end
        end

        // Record and drive the grants.
        begin
          automatic ret_t   ret_item;
          automatic wdata_t wdata_item;
          ret_item.valid   = '0;
          wdata_item.valid = '0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            port_valid[slot] = grant_valid[slot];
            port_write[slot] = grant_write;
            port_entry[slot] = grant_entry[slot];
            port_pos[slot]   = grant_pos[slot];
            sc_col_valid[slot] <= grant_valid[slot];
            sc_col_write[slot] <= grant_write;
            sc_col_ap[slot] <= 1'b0;
            sc_col_entry[slot*ENTRY_W+:ENTRY_W] <= grant_entry[slot][ENTRY_W-1:0];
            sc_col_pos[slot*RSD_POS_W+:RSD_POS_W] <= grant_pos[slot][RSD_POS_W-1:0];
            if (grant_valid[slot]) begin
              automatic int entry = grant_entry[slot];
              automatic
              int
              bank = grant_write ? rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W] :
                  rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W];
              automatic
              int
              row = grant_write ? rq_wr_row[entry*ROW_W+:ROW_W] : rq_rd_row[entry*ROW_W+:ROW_W];
              automatic
              int
              chunk = grant_write ? rq_wr_chunk[entry*RSD_CHUNK_W+:RSD_CHUNK_W] :
                  rq_rd_chunk[entry*RSD_CHUNK_W+:RSD_CHUNK_W];
              automatic int key = col_key(bank, row, chunk, grant_pos[slot]);
              sc_col_bank[slot*RSD_BANK_W+:RSD_BANK_W] <= bank[RSD_BANK_W-1:0];
              last_progress = cyc;
              if (grant_write) begin
                wdata_item.valid[slot] = 1'b1;
                wdata_item.key[slot]   = key;
                wdata_item.index[slot] = dram_hist[key].size();
                dram_hist[key].push_back('x);
              end else begin
                ret_item.valid[slot] = 1'b1;
                ret_item.key[slot]   = key;
                ret_item.index[slot] = dram_hist[key].size();
              end
            end
          end
          if (ret_item.valid != '0) begin
            ret_item.due = cyc + RD_LATENCY;
            ret_q.push_back(ret_item);
          end
          if (wdata_item.valid != '0) begin
            wdata_item.due = cyc + 3;
            wdata_q.push_back(wdata_item);
          end
        end

        // Row commands go to banks without a column command this clock.
        sc_row_valid <= 1'b0;
        if ($urandom_range(99) < row_cmd_pct) begin
          automatic int bank = $urandom_range(NUM_BANKS - 1);
          automatic bit clash = 1'b0;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (grant_valid[slot]) begin
              automatic int entry = grant_entry[slot];
              automatic
              int
              col_bank = grant_write ? rq_wr_bank[entry*RSD_BANK_W+:RSD_BANK_W] :
                  rq_rd_bank[entry*RSD_BANK_W+:RSD_BANK_W];
              if (col_bank == bank) clash = 1'b1;
            end
          end
          if (!clash) begin
            automatic int draw = $urandom_range(9);
            sc_row_valid <= 1'b1;
            sc_row_bank <= bank[RSD_BANK_W-1:0];
            sc_row_row <= $urandom_range(space_rows - 1);
            sc_row_cmd <= (draw < 6) ? RSD_CMD_ACT : (draw < 8) ? RSD_CMD_PRE :
                (draw < 9) ? RSD_CMD_REFPB : ((grant_valid == '0) ? RSD_CMD_PREA : RSD_CMD_PRE);
          end
        end
      end

      // PHY READ RETURN
      phy_rdata_valid <= '0;
      if (ret_q.size() > 0 && ret_q[0].due == cyc) begin
        automatic ret_t item = ret_q.pop_front();
        phy_rdata_valid <= item.valid;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (item.valid[slot]) begin
            automatic int key = item.key[slot];
            phy_rdata[slot*DATA_W+:DATA_W] <= (item.index[slot] == 0) ? init_col(
                key
            ) : dram_hist[key][item.index[slot]-1];
          end
        end
      end

      // REQUEST DRIVERS
      if (ordered_mode) begin
        if (!rd_busy && !wr_busy && ordered_q.size() > 0) begin
          automatic request_t request = ordered_q.pop_front();
          if (request.write) begin
            wr_cur  = request;
            wr_busy = 1'b1;
          end else begin
            rd_cur  = request;
            rd_busy = 1'b1;
          end
        end
      end else begin
        if (!rd_busy && rd_q.size() > 0) begin
          rd_cur  = rd_q.pop_front();
          rd_busy = 1'b1;
          rd_offer_cycle = cyc + 1;
        end
        if (!wr_busy && wr_q.size() > 0) begin
          wr_cur  = wr_q.pop_front();
          wr_busy = 1'b1;
          wr_offer_cycle = cyc + 1;
        end
      end
      axi_rd_valid <= rd_busy;
      axi_rd_bank  <= rd_cur.bank[RSD_BANK_W-1:0];
      axi_rd_row   <= rd_cur.row[ROW_W-1:0];
      axi_rd_chunk <= rd_cur.chunk[RSD_CHUNK_W-1:0];
      axi_rd_mask  <= rd_cur.mask;
      axi_wr_valid <= wr_busy;
      axi_wr_bank  <= wr_cur.bank[RSD_BANK_W-1:0];
      axi_wr_row   <= wr_cur.row[ROW_W-1:0];
      axi_wr_chunk <= wr_cur.chunk[RSD_CHUNK_W-1:0];
      axi_wr_mask  <= wr_cur.mask;
      axi_wr_strb  <= wr_cur.strb;
      axi_wr_data  <= wr_cur.data;

      // STATISTICS
      if (rq_stat_merge) merge_seen++;
      if (rq_stat_forward) forward_seen++;
      if (rq_age_err && !age_err_allowed) fail("age cap exceeded");
      if (rq_age_err && !age_err_q) age_err_rises++;
      age_err_q <= rq_age_err;
      urgent_rises += $countones((rq_rd_urgent & ~rd_urgent_q) | (rq_wr_urgent & ~wr_urgent_q));
      rd_urgent_q <= rq_rd_urgent;
      wr_urgent_q <= rq_wr_urgent;
      if (age_hold_random) pc_age_hold <= $urandom_range(3) == 0;

      if (cyc - last_progress > WATCHDOG) begin
        fail("no progress, test hung");
        finish_test();
      end

      // A grant counts as progress, so a column granted again and again would never trip the
      // watchdog above. The hard limit ends such a run as a failure.
      if (cyc > max_cycles) begin
        fail($sformatf("cycle limit of %0d reached, test hung", max_cycles));
        finish_test();
      end
    end
  end

  // END OF TEST CHECKS
  function automatic bit idle();
    return rd_q.size() == 0 && wr_q.size() == 0 && ordered_q.size() == 0 && !rd_busy && !wr_busy &&
        !axi_rd_valid && !axi_wr_valid && rq_wr_pend == '0 && rq_rd_pend == '0 && rq_quiet &&
        reads_drained == reads_accepted && ret_q.size() == 0 && wdata_q.size() == 0;
  endfunction

  task automatic finish_test();
    foreach (versions[key]) begin
      int expect_last = versions[key].size() - 1;
      if (!last_version.exists(key) || last_version[key] != expect_last) begin
        fail($sformatf(
             "column %h ended at version %0d of %0d",
             key,
             last_version.exists(
                 key
             ) ? last_version[key] : -1,
             expect_last
             ));
      end
      if (dram_hist[key].size() == 0 || dram_hist[key][dram_hist[key].size()-1] !== shadow[key]) begin
        fail($sformatf("DRAM column %h does not hold the newest write", key));
      end
    end
    $display(
        "INFO %s: reads %0d, writes %0d, merges %0d, forwards %0d, RMW reads %0d, hold clocks %0d, clocks %0d",
        test_name, reads_accepted, writes_accepted, merge_seen, forward_seen, rmw_seen, hold_seen, cyc);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

  task automatic wait_idle();
    int quiet_clocks = 0;
    while (quiet_clocks < 20) begin
      @(posedge clk);
      if (idle()) quiet_clocks++;
      else quiet_clocks = 0;
    end
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_accepted(int count);
    while (reads_accepted + writes_accepted < count) @(posedge clk);
  endtask

  // TESTS
  task automatic test_random(int transactions);
    for (int index = 0; index < transactions; index++) begin
      if ($urandom_range(99) < write_pct) wr_q.push_back(random_request(1'b1));
      else rd_q.push_back(random_request(1'b0));
    end
    wait_idle();
  endtask

  // A read forwards from a whole write while position 0 streams. In the first
  // phase WRs hold the write buffer read port and the source itself drains, so
  // a freed and reused source would hand the copy another chunk's data. In the
  // second phase DRAM reads hold the read buffer write port.
  task automatic test_o2();
    int stream = QUEUE_DEPTH - 4;
    int target;
    row_cmd_pct = 0;
    ordered_mode = 1'b1;
    greedy = 1'b1;
    write_first = 1'b1;
    sched_rd_en = 1'b0;
    sched_wr_en = 1'b0;
    for (int index = 0; index < stream; index++)
      ordered_q.push_back(make_write(1 + index % 3, 1, index % 8, 1, 0, 0, 0));
    wait_accepted(stream);
    sched_wr_en = 1'b1;
    ordered_q.push_back(make_write(0, 0, 0, 1, 0, 0, 0));
    ordered_q.push_back(make_read(0, 0, 0, 4'b0001));
    for (int index = 0; index < 4 * QUEUE_DEPTH; index++)
      ordered_q.push_back(make_write(1 + index % 3, 0, index % 8, 1, 0, 0, 0));
    wait_idle();
    if (hold_seen == 0) fail("write stream never starved the forwarding copy");

    hold_seen = 0;
    write_first = 1'b0;
    write_pct = 0;
    sched_rd_en = 1'b0;
    sched_wr_en = 1'b0;
    target = reads_accepted + writes_accepted + stream + 1;
    ordered_q.push_back(make_write(0, 1, 1, 1, 0, 0, 0));
    for (int index = 0; index < stream; index++)
      ordered_q.push_back(make_read(1 + index % 3, 1, index % 8, 4'b0001));
    wait_accepted(target);
    sched_rd_en = 1'b1;
    wait_clocks(RD_LATENCY - 1);
    ordered_q.push_back(make_read(0, 1, 1, 4'b0001));
    for (int index = 0; index < 4 * QUEUE_DEPTH; index++)
      ordered_q.push_back(make_read(1 + index % 3, index % 2, index % 8, 4'b0001));
    wait_clocks(8 * QUEUE_DEPTH);
    sched_wr_en = 1'b1;
    wait_idle();
    if (hold_seen == 0) fail("read stream never starved the forwarding copy");
    if (forward_seen < 2) fail("expected two forwarding copies");
  endtask

  // R_a reads column 2, W0 writes 2-3, R_b reads 3, W1 writes 0-1, W2 writes 2
  // and merges into W1.
  task automatic test_o3();
    row_cmd_pct  = 0;
    ordered_mode = 1'b1;
    sched_rd_en  = 1'b0;
    sched_wr_en  = 1'b0;
    write_first  = 1'b1;
    ordered_q.push_back(make_read(0, 0, 0, 4'b0100));
    ordered_q.push_back(make_write(0, 0, 0, 0, 0, 1, 1));
    ordered_q.push_back(make_read(0, 0, 0, 4'b1000));
    ordered_q.push_back(make_write(0, 0, 0, 1, 1, 0, 0));
    ordered_q.push_back(make_write(0, 0, 0, 0, 0, 1, 0));
    wait_accepted(5);
    wait_clocks(4);
    if (merge_seen != 1)
      fail($sformatf("expected W2 to merge into W1, saw %0d merges", merge_seen));
    sched_wr_en = 1'b1;
    wait_clocks(40);
    sched_rd_en = 1'b1;
    wait_idle();
  endtask

  // W_p and W4 are partial writes of one column with a read between them, so W4 cannot merge. R1 is
  // held while W_p owes its RMW read, and that RMW read must not wait for W4.
  task automatic test_o1();
    row_cmd_pct = 0;
    ordered_mode = 1'b1;
    sched_rd_en = 1'b0;
    sched_wr_en = 1'b0;
    rmw_en = 1'b0;
    ordered_q.push_back(make_write(0, 0, 0, 0, 1, 0, 0));  // W_old, whole
    ordered_q.push_back(make_read(0, 0, 0, 4'b0010));  // R0
    ordered_q.push_back(make_write(0, 0, 0, 0, 2, 0, 0));  // W_p, low half
    ordered_q.push_back(make_read(0, 0, 0, 4'b0010));  // R1
    ordered_q.push_back(make_write(0, 0, 0, 0, 3, 0, 0));  // W4, high half
    ordered_q.push_back(make_read(0, 0, 0, 4'b0010));  // R2
    wait_accepted(3);
    wait_clocks(20);
    if (reads_accepted != 1) fail("R1 was accepted before the RMW read of W_p");
    rmw_en = 1'b1;
    wait_accepted(6);
    wait_clocks(4);
    if (merge_seen != 0) fail("W4 merged into W_p");
    sched_rd_en = 1'b1;
    wait_clocks(30);
    sched_wr_en = 1'b1;
    wait_idle();
    if (rmw_seen < 2) fail($sformatf("expected two RMW reads, saw %0d", rmw_seen));
  endtask

  // A read and a write wait a few clocks, then the hold runs past the urgent age and the cap
  // while a second read arrives. After the release the first pair turns urgent after the rest
  // of the urgent age and the second read after all of it.
  task automatic test_age_hold();
    int urgent_age = 40;
    int before_hold = 10;
    int hold_clocks = 200;
    longint release_cycle;
    longint wr_urgent_cycle = -1;
    longint rd_first_cycle = -1;
    longint rd_second_cycle = -1;
    row_cmd_pct = 0;
    ordered_mode = 1'b1;
    sched_rd_en = 1'b0;
    sched_wr_en = 1'b0;
    cfg_urgent_age = urgent_age;
    cfg_age_cap = urgent_age + 20;
    ordered_q.push_back(make_read(0, 0, 0, 4'b0001));
    ordered_q.push_back(make_write(1, 0, 0, 1, 1, 1, 1));
    wait_accepted(2);
    wait_clocks(before_hold);

    // Held ages reach neither the urgent age nor the cap.
    pc_age_hold <= 1'b1;
    ordered_q.push_back(make_read(2, 0, 0, 4'b0001));
    repeat (hold_clocks) begin
      @(posedge clk);
      if (rq_rd_urgent != '0 || rq_wr_urgent != '0) fail("an entry turned urgent while ages were held");
    end
    if (reads_accepted != 2) fail($sformatf("%0d reads accepted during the hold, expected 2", reads_accepted));

    // The release restarts the ages where they stopped.
    pc_age_hold <= 1'b0;
    cfg_age_cap <= 14'd8000;
    release_cycle = cyc;
    while (rd_second_cycle < 0 && cyc < release_cycle + 2 * urgent_age) begin
      @(posedge clk);
      if (rq_wr_urgent != '0 && wr_urgent_cycle < 0) wr_urgent_cycle = cyc;
      if ($countones(rq_rd_urgent) >= 1 && rd_first_cycle < 0) rd_first_cycle = cyc;
      if ($countones(rq_rd_urgent) >= 2 && rd_second_cycle < 0) rd_second_cycle = cyc;
    end
    $display("INFO age_hold: urgent %0d (write), %0d and %0d (reads) clocks after the release",
             wr_urgent_cycle - release_cycle, rd_first_cycle - release_cycle, rd_second_cycle - release_cycle);
    if (wr_urgent_cycle < 0 || rd_first_cycle < 0 || rd_second_cycle < 0) begin
      fail("an entry never turned urgent after the release");
    end else begin
      if (rd_first_cycle - release_cycle < urgent_age - before_hold - 4 ||
          rd_first_cycle - release_cycle > urgent_age - before_hold + 3)
        fail("the first read did not keep the age it had before the hold");
      if (wr_urgent_cycle - release_cycle < urgent_age - before_hold - 4 ||
          wr_urgent_cycle - release_cycle > urgent_age - before_hold + 3)
        fail("the write did not keep the age it had before the hold");
      if (rd_second_cycle - release_cycle < urgent_age - 1 || rd_second_cycle - release_cycle > urgent_age + 3)
        fail("the read accepted during the hold did not start from age 0");
    end
    sched_rd_en = 1'b1;
    sched_wr_en = 1'b1;
    wait_idle();
  endtask

  // Random traffic under a hold that is set in about one clock of four, with a short urgent age and
  // cap. The queue checker compares every urgent bit and the age-cap error with its own count of the
  // clocks without the hold, so this test only makes sure that both were exercised.
  task automatic test_age_count();
    cfg_urgent_age = 14'd16;
    cfg_age_cap = 14'd24;
    age_err_allowed = 1'b1;
    age_hold_random = 1'b1;
    row_cmd_pct = 4;
    test_random(800);
    age_hold_random = 1'b0;
    pc_age_hold <= 1'b0;
    $display("INFO age_count: %0d urgent entries, %0d age-cap errors", urgent_rises, age_err_rises);
    if (urgent_rises == 0) fail("no entry turned urgent");
    if (age_err_rises == 0) fail("no entry reached the cap");
  endtask

  // An RMW_RESERVE at or above the queue depth keeps QUEUE_DEPTH - 1 entries for RMW reads and
  // leaves one to AXI reads, which must keep flowing beside partial writes.
  task automatic test_reserve(int reserve);
    int axi_entries;
    int held;
    axi_entries = QUEUE_DEPTH - ((reserve < QUEUE_DEPTH) ? reserve : QUEUE_DEPTH - 1);
    cfg_rmw_reserve = reserve[ENTRY_W:0];
    partial_pct = 50;
    fork
      test_random(600);
      forever begin
        @(posedge clk);
        held = 0;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) held += rd_tracked[entry];
        if (held > axi_entries) fail($sformatf("AXI reads hold %0d read entries, %0d allowed", held, axi_entries));
      end
    join_any
    disable fork;
    if (reads_accepted == 0) fail("no AXI read accepted");
    if (rmw_seen == 0) fail("no RMW read");
  endtask

  // A partial write and four reads are offered in the same clock. Every read is accepted after the
  // write's RMW read, the age matrix ranks that RMW read older than each of them, and the RMW read
  // turns urgent in the same clock as its write.
  task automatic test_rmw_first();
    int urgent_age = 60;
    int rmw_entry = -1;
    int wentry = -1;
    longint wr_rise = -1;
    longint rmw_rise = -1;
    row_cmd_pct = 0;
    sched_rd_en = 1'b0;
    sched_wr_en = 1'b0;
    order_check = 1'b1;
    cfg_urgent_age = urgent_age;
    wr_q.push_back(make_write(0, 0, 0, 0, 2, 0, 0));
    rd_q.push_back(make_read(0, 0, 0, 4'b0010));
    rd_q.push_back(make_read(1, 0, 0, 4'b0001));
    rd_q.push_back(make_read(2, 1, 3, 4'b1111));
    rd_q.push_back(make_read(0, 0, 0, 4'b0011));
    repeat (3 * urgent_age) begin
      @(posedge clk);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (rmw_entry < 0 && rmw_map_valid[entry]) begin
          rmw_entry = entry;
          wentry = rmw_take_wentry[entry];
        end
      end
      if (wentry >= 0 && wr_rise < 0 && rq_wr_urgent[wentry]) wr_rise = cyc;
      if (rmw_entry >= 0 && rmw_rise < 0 && rq_rd_urgent[rmw_entry]) rmw_rise = cyc;
    end
    if (reads_accepted != 4 || writes_accepted != 1) fail("the write and the four reads were not all accepted");
    if (rmw_entry < 0) begin
      fail("no RMW read was allocated");
    end else begin
      $display("INFO rmw_first: write accepted in clock %0d, RMW read in %0d, write and RMW read urgent in %0d and %0d",
               wr_accept_cycle, rmw_take_cycle[rmw_entry], wr_rise, rmw_rise);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (rd_tracked[entry]) begin
          if (rd_accept_cycle[entry] <= rmw_take_cycle[rmw_entry])
            fail($sformatf("read entry %0d was allocated before the RMW read", entry));
          if (!rq_rd_older[entry*QUEUE_DEPTH+rmw_entry] || rq_rd_older[rmw_entry*QUEUE_DEPTH+entry])
            fail($sformatf("the age matrix does not rank the RMW read older than read entry %0d", entry));
        end
      end
      if (wr_rise < 0 || rmw_rise != wr_rise) fail("the RMW read did not turn urgent with its write");
    end
    sched_rd_en = 1'b1;
    sched_wr_en = 1'b1;
    wait_idle();
  endtask

  // A partial write's RMW read is allocated four clocks after the write is accepted (two clocks of
  // hazard decision, the agent's registered request, the handshake), so a read held for it is
  // accepted RMW_LATENCY clocks after the write. Owed RMW reads are allocated one per clock, so
  // writes accepted earlier add nothing.
  localparam int RMW_LATENCY = 5;

  // With reads granted first, a read entry is held from its allocation through two clocks of hazard
  // decision, the grant, the read latency, the done flag, the copy or drain and the release, and the
  // freed entry is picked one clock later.
  localparam int ENTRY_HOLD = RD_LATENCY + 9;

  // Partial writes to chunks of their own are offered back to back while single reads arrive. A
  // read gives its first clock to a partial write at most once, and no partial write is taken while
  // it waits after that, so it waits for the RMW reads owed by then, RMW_LATENCY clocks. When the
  // stream has taken every read entry, those RMW reads may take the last free ones, and the read
  // then also waits for an RMW read entry to be freed, ENTRY_HOLD clocks.
  localparam int READ_BOUND = RMW_LATENCY + ENTRY_HOLD;

  task automatic test_partial_stream();
    int writes = 8 * QUEUE_DEPTH;
    int reads = 0;
    order_check = 1'b1;
    greedy = 1'b1;
    write_pct = 0;
    row_cmd_pct = 0;
    for (int index = 0; index < writes; index++) wr_q.push_back(make_write(index % 4, index, 0, 2, 1, 0, 0));
    wait_clocks(10);
    while (wr_q.size() > 2 * QUEUE_DEPTH) begin
      rd_q.push_back(make_read(7, 1000 + reads, 0, 4'b0001));
      reads++;
      while (rd_q.size() > 0 || rd_busy) @(posedge clk);
      wait_clocks(3);
    end
    $display("INFO partial_stream: %0d reads waited at most %0d clocks (bound %0d), %0d partial writes",
             reads, rd_wait_worst, READ_BOUND, writes_accepted);
    if (reads < 4) fail("the partial write stream ended before four reads");
    if (rd_wait_worst > READ_BOUND) fail($sformatf("a read waited %0d clocks, bound %0d", rd_wait_worst, READ_BOUND));
    wait_idle();
  endtask

  // Reads to chunks of their own are offered every clock while partial writes arrive one at a time,
  // each up to eight clocks after the last was accepted. A partial write is held off by a read that
  // has already waited, which is accepted within READ_BOUND clocks as in partial_stream, and by the
  // reserve, which a read entry freed within ENTRY_HOLD clocks ends. An RMW fill of the write buffer
  // blocks the write for one more clock, in which the read yields for nothing and so goes next.
  localparam int WRITE_BOUND = READ_BOUND + ENTRY_HOLD + 2;

  task automatic test_read_stream();
    int writes = 0;
    order_check = 1'b1;
    greedy = 1'b1;
    write_pct = 0;
    row_cmd_pct = 0;
    for (int index = 0; index < 40 * QUEUE_DEPTH; index++)
      rd_q.push_back(make_read(index % 4, 2000 + index % 64, index % 8, 4'b0001));
    wait_clocks(10);
    while (rd_q.size() > 2 * QUEUE_DEPTH) begin
      wr_q.push_back(make_write(5, 3000 + writes, 0, 2, 1, 0, 0));
      writes++;
      while (wr_q.size() > 0 || wr_busy) @(posedge clk);
      wait_clocks($urandom_range(8));
    end
    $display("INFO read_stream: %0d partial writes waited at most %0d clocks (bound %0d), %0d reads",
             writes, wr_wait_worst, WRITE_BOUND, reads_accepted);
    if (writes < 4) fail("the read stream ended before four writes");
    if (wr_wait_worst > WRITE_BOUND)
      fail($sformatf("a partial write waited %0d clocks, bound %0d", wr_wait_worst, WRITE_BOUND));
    wait_idle();
  endtask

  // Random partial writes with a reserve of one and a slow drain, so that read entries run short. The
  // queue checker asserts that free read entries never fall below the RMW reads owed. This test makes
  // sure that the two met.
  task automatic test_random_reserve();
    int tight = 0;
    cfg_rmw_reserve = 1;
    partial_pct = 60;
    drain_slow = 1'b1;
    fork
      test_random(1500);
      forever begin
        @(posedge clk);
        if (dut.u_rq_checker.owed_count > 0 && dut.u_rq_checker.free_count == dut.u_rq_checker.owed_count)
          tight++;
      end
    join_any
    disable fork;
    $display("INFO random_reserve: %0d clocks with every free read entry owed to an RMW read", tight);
    if (tight == 0) fail("free read entries never came down to the RMW reads owed");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_rmw_reserve = 2;
    cfg_urgent_age = 14'd2000;
    cfg_age_cap = 14'd8000;
    pc_age_hold = 1'b0;
    axi_rd_valid = 1'b0;
    axi_wr_valid = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_open_q[bank] = 1'b0;
      bank_row_q[bank]  = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    case (test_name)
      "random": test_random(3000);
      "random_partial": begin
        partial_pct = 50;
        test_random(2000);
      end
      "random_spread": begin
        space_banks  = 8;
        space_rows   = 4;
        space_chunks = 8;
        test_random(3000);
      end
      "o1": test_o1();
      "o2": test_o2();
      "o3": test_o3();
      "age_hold": test_age_hold();
      "age_count": test_age_count();
      "reserve_depth": test_reserve(QUEUE_DEPTH);
      "reserve_max": test_reserve(2 * QUEUE_DEPTH - 1);
      "rmw_first": test_rmw_first();
      "partial_stream": test_partial_stream();
      "read_stream": test_read_stream();
      "random_reserve": test_random_reserve();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
