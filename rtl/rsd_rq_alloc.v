// Free-entry picks and allocation handshakes of the request queues.
module rsd_rq_alloc #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    rd_valid,
    wr_valid,
    cfg_rmw_reserve,
    axi_rd_valid,
    axi_wr_valid,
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
  input wire [ENTRY_W:0] cfg_rmw_reserve;

  // REQUESTS
  input wire axi_rd_valid;
  input wire axi_wr_valid;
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

  // HANDSHAKES
  // An AXI read and an RMW read that picked the same entry go to the AXI read,
  // so no AXI ready depends on rsd_rmw.
  assign rq_rd_ready = rd_pick_valid_q;
  assign rq_rd_entry = rd_pick_q;
  assign rq_rmw_ready = rmw_pick_valid_q && rmw_target_ok && !(rd_pick_valid_q && (rd_pick_q == rmw_pick_q));
  assign rq_rmw_rentry = rmw_pick_q;
  assign rq_wr_ready = wr_pick_valid_q && !wr_block;
  assign wr_entry = wr_pick_q;

  assign rd_take = axi_rd_valid && rq_rd_ready;
  assign rmw_take = rmw_alloc_valid && rq_rmw_ready;
  assign wr_take = axi_wr_valid && rq_wr_ready && !wr_merge;

endmodule
