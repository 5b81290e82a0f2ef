// Per-PC request queues, row-hit CAM and ordering hazards.
module rsd_rq #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    axi_rd_valid,
    axi_rd_bank,
    axi_rd_row,
    axi_rd_chunk,
    axi_rd_mask,
    rq_rd_ready,
    rq_rd_entry,
    axi_wr_valid,
    axi_wr_bank,
    axi_wr_row,
    axi_wr_chunk,
    axi_wr_mask,
    axi_wr_strb,
    rq_wr_ready,
    rq_rd_done,
    axi_free_valid,
    axi_free_entry,
    rmw_alloc_valid,
    rmw_alloc_wentry,
    rq_rmw_ready,
    rq_rmw_rentry,
    rq_rmw_done,
    rmw_copy_rentry,
    rq_wr_part,
    cfg_rmw_reserve,
    cfg_urgent_age,
    cfg_age_cap,
    pc_age_hold,
    bk_open,
    bk_row,
    rq_rd_pend,
    rq_rd_issue,
    rq_rd_bank,
    rq_rd_row,
    rq_rd_chunk,
    rq_rd_hit,
    rq_rd_older,
    rq_rd_urgent,
    rq_wr_pend,
    rq_wr_issue,
    rq_wr_bank,
    rq_wr_row,
    rq_wr_chunk,
    rq_wr_hit,
    rq_wr_older,
    rq_wr_urgent,
    rq_hold_pos,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    sc_col_entry,
    sc_col_pos,
    phy_rdata_valid,
    rq_axi_wr_en,
    rq_axi_wr_new,
    rq_axi_wr_entry,
    rq_rmw_copy_mask,
    rq_ret_valid,
    rq_ret_entry,
    rq_ret_pos,
    rq_copy_rbuf_wr_en,
    rq_copy_rbuf_wr_addr,
    rq_copy_rbuf_wr_data,
    rq_copy_wbuf_rd_en,
    rq_copy_wbuf_rd_addr,
    rq_buf_fill_valid,
    rq_buf_fill_wentry,
    rq_buf_fill_rentry,
    rq_buf_fill_mask,
    rq_buf_rbuf_busy,
    rq_buf_wbuf_busy,
    rq_buf_wbuf_data,
    rq_buf_wdata_owed,
    rq_quiet,
    rq_age_err,
    rq_stat_forward,
    rq_stat_merge
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // READ CHUNK FROM RSD_AXI
  input wire axi_rd_valid;
  input wire [RSD_BANK_W-1:0] axi_rd_bank;
  input wire [ROW_W-1:0] axi_rd_row;
  input wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  input wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  output wire rq_rd_ready;
  output wire [ENTRY_W-1:0] rq_rd_entry;  // entry the chunk takes when accepted

  // WRITE CHUNK FROM RSD_AXI
  input wire axi_wr_valid;
  input wire [RSD_BANK_W-1:0] axi_wr_bank;
  input wire [ROW_W-1:0] axi_wr_row;
  input wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  input wire [RSD_CHUNK_COLS-1:0] axi_wr_mask;
  input wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  output wire rq_wr_ready;

  // READ COMPLETION AND FREE
  output wire [QUEUE_DEPTH-1:0] rq_rd_done;
  input wire axi_free_valid;
  input wire [ENTRY_W-1:0] axi_free_entry;

  // READ-MERGE-WRITE
  input wire rmw_alloc_valid;
  input wire [ENTRY_W-1:0] rmw_alloc_wentry;
  output wire rq_rmw_ready;
  output wire [ENTRY_W-1:0] rq_rmw_rentry;
  output wire [QUEUE_DEPTH-1:0] rq_rmw_done;  // RMW read entries holding all their data
  input wire [ENTRY_W-1:0] rmw_copy_rentry;
  output wire [QUEUE_DEPTH-1:0] rq_wr_part;  // write entries with unfilled partial columns and no RMW read
  input wire [ENTRY_W:0] cfg_rmw_reserve;

  // AGE
  input wire [RSD_AGE_W-1:0] cfg_urgent_age;
  input wire [RSD_AGE_W-1:0] cfg_age_cap;
  input wire pc_age_hold;  // PHY update or self-refresh exit under way

  // OPEN ROWS FROM RSD_BANK
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS*ROW_W-1:0] bk_row;

  // ENTRY STATE TO RSD_SCHED
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_pend;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_rd_issue;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_rd_bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_rd_chunk;
  output wire [QUEUE_DEPTH-1:0] rq_rd_hit;
  output wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_rd_older;  // [i*QUEUE_DEPTH+j]: j older than i
  output wire [QUEUE_DEPTH-1:0] rq_rd_urgent;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_pend;
  output wire [QUEUE_DEPTH*RSD_CHUNK_COLS-1:0] rq_wr_issue;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rq_wr_bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] rq_wr_row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rq_wr_chunk;
  output wire [QUEUE_DEPTH-1:0] rq_wr_hit;
  output wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;
  output wire [QUEUE_DEPTH-1:0] rq_wr_urgent;
  output wire [RSD_CHUNK_COLS-1:0] rq_hold_pos;  // positions the scheduler leaves free next clock

  // COMMANDS ON THE PHY PORT THIS CLOCK
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;
  input wire [ROW_W-1:0] sc_row_row;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;
  input wire [RSD_NUM_SLOTS*ENTRY_W-1:0] sc_col_entry;
  input wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] sc_col_pos;

  // PHY READ DATA VALID
  input wire [RSD_NUM_SLOTS-1:0] phy_rdata_valid;

  // TO RSD_RQ_BUF
  output wire rq_axi_wr_en;
  output wire rq_axi_wr_new;
  output wire [ENTRY_W-1:0] rq_axi_wr_entry;
  output wire [RSD_CHUNK_COLS-1:0] rq_rmw_copy_mask;
  output wire [RSD_NUM_SLOTS-1:0] rq_ret_valid;
  output wire [RSD_NUM_SLOTS*ENTRY_W-1:0] rq_ret_entry;
  output wire [RSD_NUM_SLOTS*RSD_POS_W-1:0] rq_ret_pos;
  output wire [RSD_CHUNK_COLS-1:0] rq_copy_rbuf_wr_en;
  output wire [RSD_CHUNK_COLS*ENTRY_W-1:0] rq_copy_rbuf_wr_addr;
  output wire [RSD_CHUNK_COLS*RSD_COL_DATA_W-1:0] rq_copy_rbuf_wr_data;
  output wire [RSD_CHUNK_COLS-1:0] rq_copy_wbuf_rd_en;
  output wire [RSD_CHUNK_COLS*ENTRY_W-1:0] rq_copy_wbuf_rd_addr;

  // FROM RSD_RQ_BUF
  input wire rq_buf_fill_valid;
  input wire [ENTRY_W-1:0] rq_buf_fill_wentry;
  input wire [ENTRY_W-1:0] rq_buf_fill_rentry;
  input wire [RSD_CHUNK_COLS-1:0] rq_buf_fill_mask;
  input wire [RSD_CHUNK_COLS-1:0] rq_buf_rbuf_busy;
  input wire [RSD_CHUNK_COLS-1:0] rq_buf_wbuf_busy;
  input wire [RSD_CHUNK_COLS*RSD_COL_DATA_W-1:0] rq_buf_wbuf_data;
  input wire rq_buf_wdata_owed;

  // STATUS
  output wire rq_quiet;  // no write data owed and no read data outstanding
  output wire rq_age_err;  // an entry passed the age cap
  output wire [2*RSD_CHUNK_COLS-1:0] rq_stat_forward;
  output wire rq_stat_merge;

  localparam integer COLS = RSD_CHUNK_COLS;
  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer LANES = 2;  // lane 0 AXI reads, lane 1 RMW reads

  integer slot;
  integer entry;
  integer position;

  // COLUMN EVENTS ON THE PORT
  reg [QUEUE_DEPTH*COLS-1:0] rd_issue;
  reg [QUEUE_DEPTH*COLS-1:0] wr_issue;

  always @(*) begin
    rd_issue = {QUEUE_DEPTH * COLS{1'b0}};
    wr_issue = {QUEUE_DEPTH * COLS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        for (position = 0; position < COLS; position = position + 1) begin
          if (sc_col_valid[slot] && (sc_col_entry[slot*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) &&
              (sc_col_pos[slot*RSD_POS_W+:RSD_POS_W] == position[RSD_POS_W-1:0])) begin
            if (sc_col_write[slot]) begin
              wr_issue[entry*COLS+position] = 1'b1;
            end else begin
              rd_issue[entry*COLS+position] = 1'b1;
            end
          end
        end
      end
    end
  end

  // ALLOCATION
  wire rd_take;
  wire wr_take;
  wire rmw_take;
  wire [ENTRY_W-1:0] wr_entry;
  wire wr_merge;
  wire [ENTRY_W-1:0] merge_entry;
  wire fill_valid;
  wire [ENTRY_W-1:0] fill_wentry;
  wire [ENTRY_W-1:0] fill_rentry;
  wire [COLS-1:0] fill_mask;
  wire [QUEUE_DEPTH-1:0] rd_valid;
  wire [QUEUE_DEPTH-1:0] wr_valid;
  wire [QUEUE_DEPTH-1:0] wr_owe;
  wire [COLS-1:0] axi_wr_whole;
  wire axi_wr_partial;

  rsd_rq_alloc #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .wr_valid(wr_valid),
      .wr_owe(wr_owe),
      .cfg_rmw_reserve(cfg_rmw_reserve),
      .axi_rd_valid(axi_rd_valid),
      .axi_wr_valid(axi_wr_valid),
      .axi_wr_partial(axi_wr_partial),
      .wr_merge(wr_merge),
      .wr_block(fill_valid),
      .rmw_alloc_valid(rmw_alloc_valid),
      .rmw_target_ok(rq_wr_part[rmw_alloc_wentry]),
      .rq_rd_ready(rq_rd_ready),
      .rq_rd_entry(rq_rd_entry),
      .rq_wr_ready(rq_wr_ready),
      .wr_entry(wr_entry),
      .rq_rmw_ready(rq_rmw_ready),
      .rq_rmw_rentry(rq_rmw_rentry),
      .rd_take(rd_take),
      .wr_take(wr_take),
      .rmw_take(rmw_take)
  );

  // WHOLE COLUMNS OF THE WRITE CHUNK
  genvar column;
  generate
    for (column = 0; column < COLS; column = column + 1) begin : g_whole
      assign axi_wr_whole[column] = &axi_wr_strb[column*RSD_COL_BYTES+:RSD_COL_BYTES];
    end
  endgenerate

  assign axi_wr_partial = |(axi_wr_mask & ~axi_wr_whole);

  // WRITE ENTRIES
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] wr_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] wr_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] wr_chunk;
  wire [QUEUE_DEPTH*COLS-1:0] wr_pend;
  wire [QUEUE_DEPTH*COLS-1:0] wr_whole;
  wire [QUEUE_DEPTH-1:0] wr_free;
  wire [QUEUE_DEPTH-1:0] wr_settled;
  wire [QUEUE_DEPTH-1:0] tail_clear;
  wire [QUEUE_DEPTH-1:0] close;
  wire [LANES-1:0] decide_valid;
  wire [LANES*ENTRY_W-1:0] decide_entry;
  wire [LANES*COLS-1:0] decide_forward;
  wire [LANES*COLS*ENTRY_W-1:0] decide_src;
  wire [LANES*COLS-1:0] owed_inc_valid;
  wire [COLS-1:0] copy_done;
  wire [COLS*ENTRY_W-1:0] copy_entry;
  wire [COLS*ENTRY_W-1:0] copy_src;

  assign owed_inc_valid = decide_forward & {{COLS{decide_valid[1]}}, {COLS{decide_valid[0]}}};

  rsd_rq_wrent #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W),
      .LANES(LANES)
  ) u_wrent (
      .clk(clk),
      .rst_n(rst_n),
      .axi_wr_valid(axi_wr_valid),
      .axi_wr_bank(axi_wr_bank),
      .axi_wr_row(axi_wr_row),
      .axi_wr_chunk(axi_wr_chunk),
      .axi_wr_mask(axi_wr_mask),
      .axi_wr_whole(axi_wr_whole),
      .axi_wr_partial(axi_wr_partial),
      .wr_ready(rq_wr_ready),
      .wr_take(wr_take),
      .wr_entry(wr_entry),
      .merge(wr_merge),
      .merge_entry(merge_entry),
      .tail_clear(tail_clear),
      .close(close),
      .issue(wr_issue),
      .rmw_take(rmw_take),
      .rmw_wentry(rmw_alloc_wentry),
      .fill_valid(fill_valid),
      .fill_entry(fill_wentry),
      .fill_mask(fill_mask),
      .owed_inc_valid(owed_inc_valid),
      .owed_inc_src(decide_src),
      .owed_dec_valid(copy_done),
      .owed_dec_src(copy_src),
      .settled(wr_settled),
      .valid(wr_valid),
      .bank(wr_bank),
      .row(wr_row),
      .chunk(wr_chunk),
      .pend(wr_pend),
      .whole(wr_whole),
      .part(rq_wr_part),
      .owe(wr_owe),
      .free(wr_free)
  );

  // RMW READ FIELDS FROM ITS WRITE
  wire [RSD_BANK_W-1:0] rmw_bank;
  wire [ROW_W-1:0] rmw_row;
  wire [RSD_CHUNK_W-1:0] rmw_chunk;
  wire [COLS-1:0] rmw_mask;

  assign rmw_bank  = wr_bank[rmw_alloc_wentry*RSD_BANK_W+:RSD_BANK_W];
  assign rmw_row   = wr_row[rmw_alloc_wentry*ROW_W+:ROW_W];
  assign rmw_chunk = wr_chunk[rmw_alloc_wentry*RSD_CHUNK_W+:RSD_CHUNK_W];
  assign rmw_mask  = wr_pend[rmw_alloc_wentry*COLS+:COLS] & ~wr_whole[rmw_alloc_wentry*COLS+:COLS];

  // READ ENTRIES
  wire [QUEUE_DEPTH-1:0] rd_rmw;
  wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rd_bank;
  wire [QUEUE_DEPTH*ROW_W-1:0] rd_row;
  wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] rd_chunk;
  wire [QUEUE_DEPTH*COLS-1:0] rd_mask;
  wire [QUEUE_DEPTH*COLS-1:0] rd_pend;
  wire [QUEUE_DEPTH*COLS-1:0] rd_forward;
  wire [QUEUE_DEPTH*COLS*ENTRY_W-1:0] rd_src;
  wire [QUEUE_DEPTH*COLS-1:0] rd_done;
  wire [QUEUE_DEPTH-1:0] rd_free;
  wire [QUEUE_DEPTH-1:0] rd_settled;
  reg [QUEUE_DEPTH*COLS-1:0] rd_returned;
  reg [QUEUE_DEPTH*COLS-1:0] rd_copied;
  wire [SLOTS-1:0] ret_valid;
  wire [SLOTS*ENTRY_W-1:0] ret_entry;
  wire [SLOTS*RSD_POS_W-1:0] ret_pos;

  always @(*) begin
    rd_returned = {QUEUE_DEPTH * COLS{1'b0}};
    rd_copied   = {QUEUE_DEPTH * COLS{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      for (position = 0; position < COLS; position = position + 1) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (ret_valid[slot] && (ret_entry[slot*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) &&
              (ret_pos[slot*RSD_POS_W+:RSD_POS_W] == position[RSD_POS_W-1:0])) begin
            rd_returned[entry*COLS+position] = 1'b1;
          end
        end
        if (copy_done[position] && (copy_entry[position*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
          rd_copied[entry*COLS+position] = 1'b1;
        end
      end
    end
  end

  rsd_rq_rdent #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W),
      .LANES(LANES)
  ) u_rdent (
      .clk(clk),
      .rst_n(rst_n),
      .rd_take(rd_take),
      .rd_entry(rq_rd_entry),
      .axi_rd_bank(axi_rd_bank),
      .axi_rd_row(axi_rd_row),
      .axi_rd_chunk(axi_rd_chunk),
      .axi_rd_mask(axi_rd_mask),
      .rmw_take(rmw_take),
      .rmw_rentry(rq_rmw_rentry),
      .rmw_bank(rmw_bank),
      .rmw_row(rmw_row),
      .rmw_chunk(rmw_chunk),
      .rmw_mask(rmw_mask),
      .issue(rd_issue),
      .returned(rd_returned),
      .copied(rd_copied),
      .decide_valid(decide_valid),
      .decide_entry(decide_entry),
      .decide_forward(decide_forward),
      .decide_src(decide_src),
      .axi_free_valid(axi_free_valid),
      .axi_free_entry(axi_free_entry),
      .fill_valid(fill_valid),
      .fill_rentry(fill_rentry),
      .valid(rd_valid),
      .rmw(rd_rmw),
      .bank(rd_bank),
      .row(rd_row),
      .chunk(rd_chunk),
      .mask(rd_mask),
      .pend(rd_pend),
      .forward(rd_forward),
      .src(rd_src),
      .done(rd_done),
      .free(rd_free)
  );

  // HAZARDS
  wire [QUEUE_DEPTH*COLS-1:0] rd_blocked;
  wire [QUEUE_DEPTH*COLS-1:0] wr_blocked;
  wire [QUEUE_DEPTH*COLS-1:0] rd_clear;
  wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] wr_older;

  assign rd_clear = rd_issue | rd_copied;

  rsd_rq_hazard #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W)
  ) u_hazard (
      .clk(clk),
      .rst_n(rst_n),
      .rd_take(rd_take),
      .rd_entry(rq_rd_entry),
      .axi_rd_bank(axi_rd_bank),
      .axi_rd_row(axi_rd_row),
      .axi_rd_chunk(axi_rd_chunk),
      .axi_rd_mask(axi_rd_mask),
      .rmw_take(rmw_take),
      .rmw_rentry(rq_rmw_rentry),
      .rmw_wentry(rmw_alloc_wentry),
      .rmw_mask(rmw_mask),
      .wr_take(wr_take),
      .wr_merge(wr_merge),
      .wr_entry(wr_entry),
      .merge_entry(merge_entry),
      .axi_wr_bank(axi_wr_bank),
      .axi_wr_row(axi_wr_row),
      .axi_wr_chunk(axi_wr_chunk),
      .axi_wr_mask(axi_wr_mask),
      .rd_valid(rd_valid),
      .rd_bank(rd_bank),
      .rd_row(rd_row),
      .rd_chunk(rd_chunk),
      .rd_pend(rd_pend),
      .wr_valid(wr_valid),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_chunk(wr_chunk),
      .wr_pend(wr_pend),
      .wr_whole(wr_whole),
      .wr_older(wr_older),
      .rd_clear(rd_clear),
      .wr_clear(wr_issue),
      .rd_blocked(rd_blocked),
      .wr_blocked(wr_blocked),
      .rd_settled(rd_settled),
      .wr_settled(wr_settled),
      .decide_valid(decide_valid),
      .decide_entry(decide_entry),
      .decide_forward(decide_forward),
      .decide_src(decide_src),
      .close(close),
      .tail_clear(tail_clear)
  );

  // FORWARDING COPIES
  wire [COLS-1:0] wbuf_busy;
  wire [COLS-1:0] rbuf_busy;
  wire [COLS*RSD_COL_DATA_W-1:0] wbuf_data;
  wire [COLS-1:0] copy_wbuf_rd_en;
  wire [COLS*ENTRY_W-1:0] copy_wbuf_rd_addr;
  wire [COLS-1:0] copy_rbuf_wr_en;
  wire [COLS*ENTRY_W-1:0] copy_rbuf_wr_addr;
  wire [COLS*RSD_COL_DATA_W-1:0] copy_rbuf_wr_data;

  rsd_rq_fwd #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .forward(rd_forward),
      .older(rq_rd_older),
      .src(rd_src),
      .wbuf_busy(wbuf_busy),
      .rbuf_busy(rbuf_busy),
      .wbuf_data(wbuf_data),
      .wbuf_rd_en(copy_wbuf_rd_en),
      .wbuf_rd_addr(copy_wbuf_rd_addr),
      .rbuf_wr_en(copy_rbuf_wr_en),
      .rbuf_wr_addr(copy_rbuf_wr_addr),
      .rbuf_wr_data(copy_rbuf_wr_data),
      .copy_done(copy_done),
      .copy_entry(copy_entry),
      .copy_src(copy_src),
      .hold_pos(rq_hold_pos)
  );

  // READ RETURN TAGS
  wire ret_empty;

  rsd_rq_ret #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_entry(sc_col_entry),
      .sc_col_pos(sc_col_pos),
      .phy_rdata_valid(phy_rdata_valid),
      .ret_valid(ret_valid),
      .ret_entry(ret_entry),
      .ret_pos(ret_pos),
      .ret_empty(ret_empty)
  );

  // DATA BUFFERS
  wire wdata_owed;

  assign rq_axi_wr_en = wr_take || wr_merge;
  assign rq_axi_wr_new = wr_take;
  assign rq_axi_wr_entry = wr_merge ? merge_entry : wr_entry;
  assign rq_rmw_copy_mask = rd_mask[rmw_copy_rentry*COLS+:COLS];
  assign rq_ret_valid = ret_valid;
  assign rq_ret_entry = ret_entry;
  assign rq_ret_pos = ret_pos;
  assign rq_copy_rbuf_wr_en = copy_rbuf_wr_en;
  assign rq_copy_rbuf_wr_addr = copy_rbuf_wr_addr;
  assign rq_copy_rbuf_wr_data = copy_rbuf_wr_data;
  assign rq_copy_wbuf_rd_en = copy_wbuf_rd_en;
  assign rq_copy_wbuf_rd_addr = copy_wbuf_rd_addr;

  assign fill_valid = rq_buf_fill_valid;
  assign fill_wentry = rq_buf_fill_wentry;
  assign fill_rentry = rq_buf_fill_rentry;
  assign fill_mask = rq_buf_fill_mask;
  assign rbuf_busy = rq_buf_rbuf_busy;
  assign wbuf_busy = rq_buf_wbuf_busy;
  assign wbuf_data = rq_buf_wbuf_data;
  assign wdata_owed = rq_buf_wdata_owed;

  // ROW HITS
  wire [QUEUE_DEPTH-1:0] rd_hit;
  wire [QUEUE_DEPTH-1:0] wr_hit;

  rsd_rq_hit #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W),
      .LANES(LANES)
  ) u_rd_hit (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid({rmw_take, rd_take}),
      .alloc_entry({rq_rmw_rentry, rq_rd_entry}),
      .alloc_bank({rmw_bank, axi_rd_bank}),
      .alloc_row({rmw_row, axi_rd_row}),
      .entry_bank(rd_bank),
      .entry_row(rd_row),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .hit(rd_hit)
  );

  rsd_rq_hit #(
      .NUM_BANKS(NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ROW_W(ROW_W),
      .LANES(1)
  ) u_wr_hit (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(wr_take),
      .alloc_entry(wr_entry),
      .alloc_bank(axi_wr_bank),
      .alloc_row(axi_wr_row),
      .entry_bank(wr_bank),
      .entry_row(wr_row),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .hit(wr_hit)
  );

  // AGE
  // An RMW read starts with the age its write holds after the same clock edge, so it turns urgent
  // and reaches the cap with its write. AXI chunks start at zero.
  reg [QUEUE_DEPTH-1:0] rd_active;
  reg [QUEUE_DEPTH-1:0] wr_active;
  wire rd_age_err;
  wire wr_age_err;
  wire [QUEUE_DEPTH*RSD_AGE_W-1:0] wr_age_next;
  wire [RSD_AGE_W-1:0] rmw_age;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_DEPTH*RSD_AGE_W-1:0] rd_age_next;  // only write ages are copied
  /* verilator lint_on UNUSEDSIGNAL */

  assign rmw_age = wr_age_next[rmw_alloc_wentry*RSD_AGE_W+:RSD_AGE_W];

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      rd_active[entry] = |rd_pend[entry*COLS+:COLS];
      wr_active[entry] = |wr_pend[entry*COLS+:COLS];
    end
  end

  rsd_rq_age #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .LANES(LANES)
  ) u_rd_age (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid({rmw_take, rd_take}),
      .alloc_entry({rq_rmw_rentry, rq_rd_entry}),
      .alloc_age({rmw_age, {RSD_AGE_W{1'b0}}}),
      .free(rd_free),
      .valid(rd_valid),
      .active(rd_active),
      .hold(pc_age_hold),
      .cfg_urgent_age(cfg_urgent_age),
      .cfg_age_cap(cfg_age_cap),
      .older(rq_rd_older),
      .age_next(rd_age_next),
      .urgent(rq_rd_urgent),
      .age_err(rd_age_err)
  );

  rsd_rq_age #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .LANES(1)
  ) u_wr_age (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(wr_take),
      .alloc_entry(wr_entry),
      .alloc_age({RSD_AGE_W{1'b0}}),
      .free(wr_free),
      .valid(wr_valid),
      .active(wr_active),
      .hold(pc_age_hold),
      .cfg_urgent_age(cfg_urgent_age),
      .cfg_age_cap(cfg_age_cap),
      .older(wr_older),
      .age_next(wr_age_next),
      .urgent(rq_wr_urgent),
      .age_err(wr_age_err)
  );

  assign rq_wr_older = wr_older;

  // ENTRY STATE TO RSD_SCHED
  // A column waiting for a forwarding copy never needs the DRAM.
  reg [QUEUE_DEPTH*COLS-1:0] rd_pend_out;
  reg [QUEUE_DEPTH*COLS-1:0] rd_issue_out;
  reg [QUEUE_DEPTH*COLS-1:0] wr_pend_out;
  reg [QUEUE_DEPTH*COLS-1:0] wr_issue_out;
  reg [QUEUE_DEPTH-1:0] rd_done_out;
  reg [QUEUE_DEPTH-1:0] rmw_done_out;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      rd_pend_out[entry*COLS+:COLS] = {COLS{rd_valid[entry]}} & rd_pend[entry*COLS+:COLS] &
          ~rd_forward[entry*COLS+:COLS];
      rd_issue_out[entry*COLS+:COLS] = rd_pend_out[entry*COLS+:COLS] & ~rd_blocked[entry*COLS+:COLS] &
          {COLS{rd_settled[entry]}};
      wr_pend_out[entry*COLS+:COLS] = {COLS{wr_valid[entry]}} & wr_pend[entry*COLS+:COLS];
      wr_issue_out[entry*COLS+:COLS] = wr_pend_out[entry*COLS+:COLS] & wr_whole[entry*COLS+:COLS] &
          ~wr_blocked[entry*COLS+:COLS] & {COLS{wr_settled[entry]}};
      rd_done_out[entry] = rd_valid[entry] && !rd_rmw[entry] &&
          (rd_done[entry*COLS+:COLS] == rd_mask[entry*COLS+:COLS]);
      rmw_done_out[entry] = rd_valid[entry] && rd_rmw[entry] &&
          (rd_done[entry*COLS+:COLS] == rd_mask[entry*COLS+:COLS]);
    end
  end

  assign rq_rd_pend = rd_pend_out;
  assign rq_rd_issue = rd_issue_out;
  assign rq_rd_bank = rd_bank;
  assign rq_rd_row = rd_row;
  assign rq_rd_chunk = rd_chunk;
  assign rq_rd_hit = rd_hit & rd_valid;
  assign rq_wr_pend = wr_pend_out;
  assign rq_wr_issue = wr_issue_out;
  assign rq_wr_bank = wr_bank;
  assign rq_wr_row = wr_row;
  assign rq_wr_chunk = wr_chunk;
  assign rq_wr_hit = wr_hit & wr_valid;
  assign rq_rd_done = rd_done_out;
  assign rq_rmw_done = rmw_done_out;

  // STATUS
  assign rq_quiet = !wdata_owed && ret_empty && !(|sc_col_valid);
  assign rq_age_err = rd_age_err || wr_age_err;

  // Event pulses leave from flops, so the counters see them one clock late.
  reg [LANES*COLS-1:0] stat_forward_q;
  reg stat_merge_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_forward_q <= {LANES * COLS{1'b0}};
      stat_merge_q   <= 1'b0;
    end else begin
      stat_forward_q <= owed_inc_valid;
      stat_merge_q   <= wr_merge;
    end
  end

  assign rq_stat_forward = stat_forward_q;
  assign rq_stat_merge   = stat_merge_q;

endmodule
