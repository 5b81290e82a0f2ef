// Free-entry picks and allocation handshakes of the request queues.
module rsd_rq_alloc #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    rd_valid,
    wr_valid,
    wr_owe,
    cfg_rmw_reserve,
    axi_rd_valid,
    axi_wr_valid,
    axi_wr_partial,
    wr_merge,
    wr_block,
    rmw_alloc_valid,
    rmw_target_ok,
    rq_rd_ready,
    rq_rd_entry,
    rq_wr_ready,
    wr_entry,
    rq_rmw_ready,
    rq_rmw_rentry,
    rd_take,
    wr_take,
    rmw_take
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // ENTRY OCCUPANCY
  input wire [QUEUE_DEPTH-1:0] rd_valid;
  input wire [QUEUE_DEPTH-1:0] wr_valid;
  input wire [QUEUE_DEPTH-1:0] wr_owe;  // write entries that still owe an RMW read
  input wire [ENTRY_W:0] cfg_rmw_reserve;

  // REQUESTS
  input wire axi_rd_valid;
  input wire axi_wr_valid;
  input wire axi_wr_partial;  // the write chunk has a column with missing strobes
  input wire wr_merge;  // the write chunk merges and takes no entry
  input wire wr_block;  // write buffer write port taken by an RMW fill
  input wire rmw_alloc_valid;
  input wire rmw_target_ok;

  // HANDSHAKES
  output wire rq_rd_ready;
  output wire [ENTRY_W-1:0] rq_rd_entry;
  output wire rq_wr_ready;
  output wire [ENTRY_W-1:0] wr_entry;
  output wire rq_rmw_ready;
  output wire [ENTRY_W-1:0] rq_rmw_rentry;
  output wire rd_take;
  output wire wr_take;
  output wire rmw_take;

  // PICK FUNCTIONS
  function automatic [ENTRY_W:0] first_set;
    input [QUEUE_DEPTH-1:0] vector;
    integer index;
    begin
      first_set = {(ENTRY_W + 1) {1'b0}};
      for (index = QUEUE_DEPTH - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          first_set = {1'b1, index[ENTRY_W-1:0]};
        end
      end
    end
  endfunction

  function automatic [ENTRY_W:0] last_set;
    input [QUEUE_DEPTH-1:0] vector;
    integer index;
    begin
      last_set = {(ENTRY_W + 1) {1'b0}};
      for (index = 0; index < QUEUE_DEPTH; index = index + 1) begin
        if (vector[index]) begin
          last_set = {1'b1, index[ENTRY_W-1:0]};
        end
      end
    end
  endfunction

  // GENERAL POOL
  // The top cfg_rmw_reserve read entries hold RMW reads only. Entry 0 is never
  // reserved, so a reserve at or above the depth still leaves AXI reads one entry.
  wire [QUEUE_DEPTH-1:0] rd_general;

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_pool
      if (entry == 0) begin : g_axi
        assign rd_general[entry] = 1'b1;
      end else begin : g_shared
        localparam [ENTRY_W+1:0] INDEX = entry;
        localparam [ENTRY_W+1:0] LIMIT = QUEUE_DEPTH[ENTRY_W+1:0];
        assign rd_general[entry] = ({1'b0, cfg_rmw_reserve} + INDEX) < LIMIT;
      end
    end
  endgenerate

  // PICK REGISTERS
  reg rd_pick_valid_q;
  reg [ENTRY_W-1:0] rd_pick_q;
  reg rmw_pick_valid_q;
  reg [ENTRY_W-1:0] rmw_pick_q;
  reg wr_pick_valid_q;
  reg [ENTRY_W-1:0] wr_pick_q;

  wire [QUEUE_DEPTH-1:0] rd_pick_onehot;
  wire [QUEUE_DEPTH-1:0] rmw_pick_onehot;
  wire [QUEUE_DEPTH-1:0] wr_pick_onehot;
  wire [QUEUE_DEPTH-1:0] rd_open;
  wire [QUEUE_DEPTH-1:0] rd_open_after_rd;
  wire [QUEUE_DEPTH-1:0] rd_open_after_rmw;
  wire [QUEUE_DEPTH-1:0] rd_open_after_both;
  wire [1:0] read_takes;  // {RMW, AXI}
  reg [ENTRY_W:0] rd_pick_d;
  reg [ENTRY_W:0] rmw_pick_d;
  wire [ENTRY_W:0] wr_pick_d;

  assign rd_pick_onehot = {{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1} << rd_pick_q;
  assign rmw_pick_onehot = {{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1} << rmw_pick_q;
  assign wr_pick_onehot = {{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1} << wr_pick_q;

  // NEXT PICKS
  // Entries freed this clock come back one clock later, so the picks see only
  // registered occupancy and this clock's allocations. The RMW take settles
  // late in the clock, so a pick is formed for every outcome of the takes and
  // the takes only select one.
  assign read_takes = {rmw_take, rd_take};
  assign rd_open = ~rd_valid;
  assign rd_open_after_rd = rd_open & ~rd_pick_onehot;
  assign rd_open_after_rmw = rd_open & ~rmw_pick_onehot;
  assign rd_open_after_both = rd_open_after_rd & ~rmw_pick_onehot;

  always @(*) begin
    case (read_takes)
      2'b01: begin
        rd_pick_d  = first_set(rd_open_after_rd & rd_general);
        rmw_pick_d = last_set(rd_open_after_rd);
      end
      2'b10: begin
        rd_pick_d  = first_set(rd_open_after_rmw & rd_general);
        rmw_pick_d = last_set(rd_open_after_rmw);
      end
      2'b11: begin
        rd_pick_d  = first_set(rd_open_after_both & rd_general);
        rmw_pick_d = last_set(rd_open_after_both);
      end
      default: begin
        rd_pick_d  = first_set(rd_open & rd_general);
        rmw_pick_d = last_set(rd_open);
      end
    endcase
  end

  assign wr_pick_d = wr_take ? first_set(~wr_valid & ~wr_pick_onehot) : first_set(~wr_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pick_valid_q <= 1'b0;
      rd_pick_q <= {ENTRY_W{1'b0}};
      rmw_pick_valid_q <= 1'b0;
      rmw_pick_q <= {ENTRY_W{1'b0}};
      wr_pick_valid_q <= 1'b0;
      wr_pick_q <= {ENTRY_W{1'b0}};
    end else begin
      rd_pick_valid_q <= rd_pick_d[ENTRY_W];
      rd_pick_q <= rd_pick_d[ENTRY_W-1:0];
      rmw_pick_valid_q <= rmw_pick_d[ENTRY_W];
      rmw_pick_q <= rmw_pick_d[ENTRY_W-1:0];
      wr_pick_valid_q <= wr_pick_d[ENTRY_W];
      wr_pick_q <= wr_pick_d[ENTRY_W-1:0];
    end
  end

  // RESERVE FOR OWED RMW READS
  // Each leaf adds one for a free read entry and takes one away for a write entry that owes an RMW
  // read, so the root is the number of free read entries less the RMW reads owed.
  localparam integer MARGIN_W = ENTRY_W + 2;
  localparam integer NODES = 2 * QUEUE_DEPTH - 1;

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_margin
      wire [MARGIN_W-1:0] sum;
      if (node >= QUEUE_DEPTH - 1) begin : g_leaf
        assign sum = {{(MARGIN_W - 1) {1'b0}}, !rd_valid[node-(QUEUE_DEPTH-1)]} -
            {{(MARGIN_W - 1) {1'b0}}, wr_owe[node-(QUEUE_DEPTH-1)]};
      end else begin : g_pair
        assign sum = g_margin[2*node+1].sum + g_margin[2*node+2].sum;
      end
    end
  endgenerate

  // The room is registered, because the adder tree in front of the AXI write ready missed the clock. It is
  // formed from this clock's margin less the read or partial chunk taken in it. Entries freed in the clock
  // are left out, so the room never stands for more free entries than the next clock has.
  wire [MARGIN_W-1:0] reserve_margin = g_margin[0].sum;
  wire [MARGIN_W-1:0] margin_after;
  wire partial_take;
  reg reserve_room_q;

  assign partial_take = wr_take && axi_wr_partial;
  assign margin_after = reserve_margin - {{(MARGIN_W - 1) {1'b0}}, rd_take} -
      {{(MARGIN_W - 1) {1'b0}}, partial_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_room_q <= 1'b1;
    end else begin
      reserve_room_q <= !margin_after[MARGIN_W-1] && (margin_after != {MARGIN_W{1'b0}});
    end
  end

  wire rmw_owed = |wr_owe;

  // READ WAIT FLAG
  // Set once an offered read with a picked entry is not taken, and held until a read is taken.
  reg  read_waited_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_waited_q <= 1'b0;
    end else begin
      read_waited_q <= axi_rd_valid && !rd_take && (read_waited_q || rd_pick_valid_q);
    end
  end

  // HANDSHAKES
  // The age matrix ranks reads, so an RMW read must be allocated ahead of every read accepted after
  // the chunk that made its column partial. Reads are held while any write entry owes an RMW read,
  // and never go in the clock of a partial chunk. A read that has already waited goes ahead of
  // partial chunks, and any other read gives its clock to one that a write entry is picked for. A
  // partial chunk also needs more free read entries than RMW reads owed, so every owed RMW read finds
  // an entry.
  wire partial_write_ok = reserve_room_q && !(read_waited_q && axi_rd_valid);
  wire read_yields = axi_wr_valid && axi_wr_partial && wr_pick_valid_q && reserve_room_q && !read_waited_q;

  assign rq_rd_ready = rd_pick_valid_q && !rmw_owed && !read_yields;
  assign rq_rd_entry = rd_pick_q;
  assign rq_wr_ready = wr_pick_valid_q && !wr_block && (!axi_wr_partial || partial_write_ok);
  assign wr_entry = wr_pick_q;

  // An RMW read gives way only to an AXI read taken on the same entry, which cannot happen while one
  // is owed. A held AXI read must not block it.
  assign rq_rmw_ready = rmw_pick_valid_q && rmw_target_ok && !(rd_take && (rd_pick_q == rmw_pick_q));
  assign rq_rmw_rentry = rmw_pick_q;

  assign rd_take = axi_rd_valid && rq_rd_ready;
  assign rmw_take = rmw_alloc_valid && rq_rmw_ready;
  assign wr_take = axi_wr_valid && rq_wr_ready && !wr_merge;

endmodule
