// Burst walker that cuts one AXI burst into 128-byte chunks, one per take.
module rsd_axi_burst #(
    parameter integer NUM_BANKS = 48,
    parameter integer AXI_ID_W  = 8
) (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_id,
    cmd_addr,
    cmd_len,
    cmd_size,
    cmd_burst,
    chunk_valid,
    chunk_take,
    chunk_id,
    chunk_addr,
    chunk_beats_m1,
    chunk_mask,
    chunk_last,
    chunk_err
);

  `include "rsd_defs.vh"

  localparam integer NUM_SIDS = (NUM_BANKS < 16) ? 1 : NUM_BANKS / 16;
  localparam integer OFFSET_W = 7;  // byte in the 128-byte block
  localparam integer BLOCK_W = RSD_AXI_ADDR_W - OFFSET_W;
  localparam integer WRAP_BLK_W = 4;  // a WRAP spans at most 16 blocks
  localparam integer LOG_W = 4;
  localparam [OFFSET_W-1:0] OFFSET_ONES = {OFFSET_W{1'b1}};
  localparam [LOG_W-1:0] BLOCK_LOG = 4'd7;
  localparam [RSD_CHUNK_COLS-1:0] ALL_COLS = {RSD_CHUNK_COLS{1'b1}};
  localparam [RSD_SID_W-1:0] NUM_SIDS_W = NUM_SIDS[RSD_SID_W-1:0];

  input wire clk;
  input wire rst_n;

  // BURST FROM THE QUEUE
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [AXI_ID_W-1:0] cmd_id;
  input wire [RSD_AXI_ADDR_W-1:0] cmd_addr;
  input wire [RSD_AXI_LEN_W-1:0] cmd_len;
  input wire [RSD_AXI_SIZE_W-1:0] cmd_size;
  input wire [RSD_AXI_BURST_W-1:0] cmd_burst;

  // CURRENT CHUNK
  output wire chunk_valid;
  input wire chunk_take;
  output wire [AXI_ID_W-1:0] chunk_id;
  output wire [RSD_AXI_ADDR_W-1:0] chunk_addr;  // first beat of the chunk
  output wire [RSD_AXI_LEN_W-1:0] chunk_beats_m1;
  output wire [RSD_CHUNK_COLS-1:0] chunk_mask;  // columns the beats' address ranges touch
  output wire chunk_last;  // last chunk of the burst
  output wire chunk_err;  // decode error, whole burst as one chunk

  reg burst_valid_q;
  reg [AXI_ID_W-1:0] id_q;
  reg [RSD_AXI_ADDR_W-1:0] addr_q;
  reg [RSD_AXI_LEN_W-1:0] rem_m1_q;  // beats left, less one
  reg [RSD_AXI_SIZE_W-1:0] size_q;
  reg wrap_q;  // WRAP over more than one block
  reg [WRAP_BLK_W-1:0] wrap_blk_mask_q;
  reg single_q;  // the burst is one chunk
  reg [RSD_POS_W-1:0] single_lo_q;  // first and last column of a one-chunk burst
  reg [RSD_POS_W-1:0] single_hi_q;
  reg err_q;

  // LOAD DECODE
  wire load;
  wire [OFFSET_W-1:0] cmd_size_mask;
  wire [LOG_W-1:0] cmd_len_log;
  wire [LOG_W-1:0] cmd_wrap_log;
  wire cmd_is_fixed;
  wire cmd_is_wrap;
  wire cmd_wrap_small;
  wire [OFFSET_W-1:0] cmd_wrap_mask;
  wire [WRAP_BLK_W-1:0] cmd_wrap_blk_mask;
  wire cmd_err;
  wire [RSD_POS_W-1:0] cmd_lo_col;
  wire [RSD_POS_W-1:0] cmd_hi_col;
  wire [OFFSET_W-RSD_POS_W-1:0] unused_cmd_lo_bits;
  wire [OFFSET_W-RSD_POS_W-1:0] unused_cmd_hi_bits;

  assign cmd_size_mask = ~(OFFSET_ONES << cmd_size);
  assign cmd_len_log = cmd_len[3] ? 4'd4 : cmd_len[2] ? 4'd3 : cmd_len[1] ? 4'd2 : 4'd1;
  assign cmd_wrap_log = {1'b0, cmd_size} + cmd_len_log;
  assign cmd_is_fixed = (cmd_burst == RSD_BURST_FIXED);
  assign cmd_is_wrap = (cmd_burst == RSD_BURST_WRAP);
  assign cmd_wrap_small = (cmd_wrap_log <= BLOCK_LOG);
  assign cmd_wrap_mask = ~(OFFSET_ONES << cmd_wrap_log[2:0]);
  assign cmd_wrap_blk_mask = ~({WRAP_BLK_W{1'b1}} << (cmd_wrap_log - BLOCK_LOG));
  assign cmd_err = (NUM_SIDS < 4) && (cmd_addr[RSD_ADDR_SID_LSB+:RSD_SID_W] >= NUM_SIDS_W);
  assign {cmd_lo_col, unused_cmd_lo_bits} = cmd_is_fixed ? cmd_addr[OFFSET_W-1:0] : (cmd_addr[OFFSET_W-1:0] & ~cmd_wrap_mask);
  assign {cmd_hi_col, unused_cmd_hi_bits} = cmd_is_fixed ? (cmd_addr[OFFSET_W-1:0] | cmd_size_mask) :
      (cmd_addr[OFFSET_W-1:0] | cmd_wrap_mask);

  // CHUNK CUT
  wire [OFFSET_W-1:0] size_mask;
  wire [OFFSET_W-1:0] beat_offset;
  wire [RSD_AXI_LEN_W-1:0] room;  // beats from this one to the block end
  wire fits;
  wire [OFFSET_W-1:0] rem_bytes;
  wire [RSD_POS_W-1:0] multi_hi_col;
  wire [OFFSET_W-RSD_POS_W-1:0] unused_multi_hi_bits;
  wire [RSD_POS_W-1:0] lo_col;
  wire [RSD_POS_W-1:0] hi_col;
  wire [BLOCK_W-1:0] block;
  wire [BLOCK_W-1:0] block_inc;
  wire [BLOCK_W-1:0] block_next;

  assign size_mask = ~(OFFSET_ONES << size_q);
  assign beat_offset = addr_q[OFFSET_W-1:0] & ~size_mask;
  assign room = (8'd128 - {1'b0, beat_offset}) >> size_q;
  assign fits = (rem_m1_q < room);
  assign chunk_last = single_q || fits;
  assign chunk_beats_m1 = chunk_last ? rem_m1_q : (room - 1'b1);

  // A fitting remainder ends inside the block, so seven bits of the end offset suffice.
  assign rem_bytes = rem_m1_q[OFFSET_W-1:0] << size_q;
  assign {multi_hi_col, unused_multi_hi_bits} = fits ? (beat_offset + rem_bytes + size_mask) :
      OFFSET_ONES;
  assign lo_col = single_q ? single_lo_q : addr_q[OFFSET_W-1-:RSD_POS_W];
  assign hi_col = single_q ? single_hi_q : multi_hi_col;
  assign chunk_mask = err_q ? {RSD_CHUNK_COLS{1'b0}} :
      ((ALL_COLS << lo_col) & (ALL_COLS >> (2'd3 - hi_col)));

  // NEXT BLOCK
  assign block = addr_q[RSD_AXI_ADDR_W-1:OFFSET_W];
  assign block_inc = block + 1'b1;
  assign block_next = wrap_q ? {block[BLOCK_W-1:WRAP_BLK_W],
      (block[WRAP_BLK_W-1:0] & ~wrap_blk_mask_q) | (block_inc[WRAP_BLK_W-1:0] & wrap_blk_mask_q)}
      : block_inc;

  assign cmd_ready = !burst_valid_q || (chunk_take && chunk_last);
  assign load = cmd_valid && cmd_ready;

  // BURST STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (cmd_ready) begin
      burst_valid_q <= cmd_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q <= {AXI_ID_W{1'b0}};
      addr_q <= {RSD_AXI_ADDR_W{1'b0}};
      rem_m1_q <= {RSD_AXI_LEN_W{1'b0}};
      size_q <= {RSD_AXI_SIZE_W{1'b0}};
      wrap_q <= 1'b0;
      wrap_blk_mask_q <= {WRAP_BLK_W{1'b0}};
      single_q <= 1'b0;
      single_lo_q <= {RSD_POS_W{1'b0}};
      single_hi_q <= {RSD_POS_W{1'b0}};
      err_q <= 1'b0;
    end else if (load) begin
      id_q <= cmd_id;
      addr_q <= cmd_addr;
      rem_m1_q <= cmd_len;
      size_q <= cmd_size;
      wrap_q <= cmd_is_wrap && !cmd_wrap_small;
      wrap_blk_mask_q <= cmd_wrap_blk_mask;
      single_q <= cmd_is_fixed || (cmd_is_wrap && cmd_wrap_small) || cmd_err;
      single_lo_q <= cmd_lo_col;
      single_hi_q <= cmd_hi_col;
      err_q <= cmd_err;
    end else if (chunk_take) begin
      addr_q   <= {block_next, {OFFSET_W{1'b0}}};
      rem_m1_q <= rem_m1_q - room;
    end
  end

  assign chunk_valid = burst_valid_q;
  assign chunk_id = id_q;
  assign chunk_addr = addr_q;
  assign chunk_err = err_q;

endmodule
