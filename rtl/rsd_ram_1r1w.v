// Simple dual-port RAM with a bit write mask and a registered read port.
module rsd_ram_1r1w #(
    parameter integer DEPTH = 32,
    parameter integer WIDTH = 256,
    parameter integer FORCE_MACRO = 0  // 1 maps onto macros at any size
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask,
    rd_en,
    rd_addr,
    rd_data
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;

  // WRITE PORT
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;  // 1 writes the bit

  // READ PORT
  // Data appears one clock after rd_en and holds until the next read. A read
  // of the address written in the same clock returns the old data.
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

`ifdef RSD_ASAP7_RAM
  // ASAP7 MACRO SELECTION
  // Arrays up to 4,096 bits stay as flops unless forced, matching the flow's
  // memory limit. The macro is the smallest fakeregfile that holds DEPTH words.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACRO = (FORCE_MACRO != 0 || DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer TILE_ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam integer PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
  localparam integer WIDE_ADDR_W = ADDR_W + MACRO_ADDR_W;
`else
  localparam integer USE_MACRO = 0;
`endif

  genvar word;
`ifdef RSD_ASAP7_RAM
  genvar tile_row;
  genvar column;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flops
      wire [DEPTH*WIDTH-1:0] words;
      reg [WIDTH-1:0] rd_data_q;

      // STORAGE
      for (word = 0; word < DEPTH; word = word + 1) begin : g_word
        reg [WIDTH-1:0] word_q;

        always @(posedge clk) begin
          if (wr_en && (wr_addr == word)) begin
            word_q <= (word_q & ~wr_mask) | (wr_data & wr_mask);
          end
        end

        assign words[word*WIDTH+:WIDTH] = word_q;
      end

      // READ
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= words[rd_addr*WIDTH+:WIDTH];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

`ifdef RSD_ASAP7_RAM
  generate
    if (USE_MACRO != 0) begin : g_macros
      wire [PADDED_W-1:0] wr_data_padded;
      wire [PADDED_W-1:0] wr_mask_padded;
      wire [WIDE_ADDR_W-1:0] wr_addr_wide;
      wire [WIDE_ADDR_W-1:0] rd_addr_wide;
      // Pad bits of the last tile column are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILE_ROWS*PADDED_W-1:0] rd_rows;
      /* verilator lint_on UNUSEDSIGNAL */

      // Pad bits are never written.
      assign wr_data_padded[WIDTH-1:0] = wr_data;
      assign wr_mask_padded[WIDTH-1:0] = wr_mask;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wr_data_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
        assign wr_mask_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      assign wr_addr_wide = {{MACRO_ADDR_W{1'b0}}, wr_addr};
      assign rd_addr_wide = {{MACRO_ADDR_W{1'b0}}, rd_addr};

      // MACRO TILES
      for (tile_row = 0; tile_row < TILE_ROWS; tile_row = tile_row + 1) begin : g_row
        wire tile_wr_en = wr_en && ((wr_addr_wide >> MACRO_ADDR_W) == tile_row);
        wire tile_rd_en = rd_en && ((rd_addr_wide >> MACRO_ADDR_W) == tile_row);

        for (column = 0; column < TILE_COLUMNS; column = column + 1) begin : g_column
          localparam integer LSB = column * MACRO_WIDTH;
          wire [MACRO_WIDTH-1:0] tile_rd_data;

          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(tile_rd_en),
                .raddr_in(rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(tile_wr_en),
                .waddr_in(wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data_padded[LSB+:MACRO_WIDTH]),
                .wmask_in(wr_mask_padded[LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(tile_rd_en),
                .raddr_in(rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(tile_wr_en),
                .waddr_in(wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data_padded[LSB+:MACRO_WIDTH]),
                .wmask_in(wr_mask_padded[LSB+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(tile_rd_en),
                .raddr_in(rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(tile_wr_en),
                .waddr_in(wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data_padded[LSB+:MACRO_WIDTH]),
                .wmask_in(wr_mask_padded[LSB+:MACRO_WIDTH])
            );
          end

          assign rd_rows[tile_row*PADDED_W+LSB+:MACRO_WIDTH] = tile_rd_data;
        end
      end

      // ROW SELECT
      if (TILE_ROWS > 1) begin : g_row_select
        reg [TILE_ROW_W-1:0] rd_tile_row_q;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_tile_row_q <= rd_addr_wide[MACRO_ADDR_W+:TILE_ROW_W];
          end
        end

        assign rd_data = rd_rows[rd_tile_row_q*PADDED_W+:WIDTH];
      end else begin : g_one_row
        assign rd_data = rd_rows[WIDTH-1:0];
      end
    end
  endgenerate
`endif

endmodule
