// Write splitter that packs W beats into 128-byte chunks for the pseudo-channel write queues.
module rsd_axi_wsplit #(
    parameter integer NUM_BANKS = 48,
    parameter integer AXI_ID_W = 8,
    parameter integer ROW_W = 15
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
    cfg_mask_pc,
    cfg_mask_bg0,
    cfg_mask_bg1,
    cfg_mask_ba0,
    cfg_mask_ba1,
    init_ready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    axi_wr_valid,
    axi_wr_bank,
    axi_wr_row,
    axi_wr_chunk,
    axi_wr_mask,
    axi_wr_strb,
    axi_wr_data,
    rq_wr_ready,
    report_busy,
    report_valid,
    report_addr,
    resp_valid,
    resp_id,
    resp_err
);

  `include "rsd_defs.vh"

  localparam integer COL_STRB_W = RSD_COL_BYTES;

  input wire clk;
  input wire rst_n;

  // AW QUEUE HEAD
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [AXI_ID_W-1:0] cmd_id;
  input wire [RSD_AXI_ADDR_W-1:0] cmd_addr;
  input wire [RSD_AXI_LEN_W-1:0] cmd_len;
  input wire [RSD_AXI_SIZE_W-1:0] cmd_size;
  input wire [RSD_AXI_BURST_W-1:0] cmd_burst;

  // MAP
  input wire [ROW_W-1:0] cfg_mask_pc;
  input wire [ROW_W-1:0] cfg_mask_bg0;
  input wire [ROW_W-1:0] cfg_mask_bg1;
  input wire [ROW_W-1:0] cfg_mask_ba0;
  input wire [ROW_W-1:0] cfg_mask_ba1;

  // AXI4 WRITE DATA
  input wire init_ready;
  input wire [RSD_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [RSD_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  // WRITE CHUNK TO A PC QUEUE
  output wire [RSD_NUM_PC-1:0] axi_wr_valid;
  output wire [RSD_BANK_W-1:0] axi_wr_bank;
  output wire [ROW_W-1:0] axi_wr_row;
  output wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  output wire [RSD_CHUNK_COLS-1:0] axi_wr_mask;
  output wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  output wire [RSD_AXI_DATA_W-1:0] axi_wr_data;
  input wire [RSD_NUM_PC-1:0] rq_wr_ready;

  // DECODE ERROR AND RESPONSE
  input wire report_busy;
  output wire report_valid;
  output wire [RSD_AXI_ADDR_W-1:0] report_addr;
  output wire resp_valid;
  output wire [AXI_ID_W-1:0] resp_id;
  output wire resp_err;

  wire unused_burst_ready;
  wire chunk_valid;
  wire chunk_take;
  wire [AXI_ID_W-1:0] chunk_id;
  wire [RSD_AXI_ADDR_W-1:0] chunk_addr;
  wire [RSD_AXI_LEN_W-1:0] chunk_beats_m1;
  wire [RSD_CHUNK_COLS-1:0] chunk_mask;
  wire chunk_last;
  wire chunk_err;
  wire map_pc;
  wire [RSD_BANK_W-1:0] map_bank;
  wire [ROW_W-1:0] map_row;
  wire [RSD_CHUNK_W-1:0] map_chunk;

  // CHUNK BEING FILLED
  reg fill_valid_q;
  reg [RSD_AXI_LEN_W-1:0] fill_left_q;  // beats still to come, less one
  reg fill_pc_q;
  reg [RSD_BANK_W-1:0] fill_bank_q;
  reg [ROW_W-1:0] fill_row_q;
  reg [RSD_CHUNK_W-1:0] fill_chunk_q;
  reg [RSD_CHUNK_COLS-1:0] fill_cols_q;
  reg fill_last_q;
  reg fill_err_q;
  reg [AXI_ID_W-1:0] fill_id_q;
  reg [RSD_AXI_STRB_W-1:0] pack_strb_q;
  reg [RSD_AXI_DATA_W-1:0] pack_data_q;

  // CHUNK TO THE QUEUE
  reg out_valid_q;
  reg out_send_q;  // has strobes and maps to memory
  reg out_pc_q;
  reg [RSD_BANK_W-1:0] out_bank_q;
  reg [ROW_W-1:0] out_row_q;
  reg [RSD_CHUNK_W-1:0] out_chunk_q;
  reg [RSD_CHUNK_COLS-1:0] out_mask_q;
  reg [RSD_AXI_STRB_W-1:0] out_strb_q;
  reg [RSD_AXI_DATA_W-1:0] out_data_q;
  reg out_burst_last_q;
  reg out_err_q;
  reg [AXI_ID_W-1:0] out_id_q;

  wire out_accept;
  wire out_free;
  wire beat;
  wire fill_end;
  wire [RSD_AXI_STRB_W-1:0] beat_strb;
  wire [RSD_AXI_STRB_W-1:0] merged_strb;
  wire [RSD_AXI_DATA_W-1:0] merged_data;
  wire [RSD_CHUNK_COLS-1:0] merged_mask;

  // CUT AND MAP
  rsd_axi_burst #(
      .NUM_BANKS(NUM_BANKS),
      .AXI_ID_W (AXI_ID_W)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(unused_burst_ready),
      .cmd_id(cmd_id),
      .cmd_addr(cmd_addr),
      .cmd_len(cmd_len),
      .cmd_size(cmd_size),
      .cmd_burst(cmd_burst),
      .chunk_valid(chunk_valid),
      .chunk_take(chunk_take),
      .chunk_id(chunk_id),
      .chunk_addr(chunk_addr),
      .chunk_beats_m1(chunk_beats_m1),
      .chunk_mask(chunk_mask),
      .chunk_last(chunk_last),
      .chunk_err(chunk_err)
  );

  rsd_axi_map #(
      .ROW_W(ROW_W)
  ) u_map (
      .addr(chunk_addr),
      .cfg_mask_pc(cfg_mask_pc),
      .cfg_mask_bg0(cfg_mask_bg0),
      .cfg_mask_bg1(cfg_mask_bg1),
      .cfg_mask_ba0(cfg_mask_ba0),
      .cfg_mask_ba1(cfg_mask_ba1),
      .map_pc(map_pc),
      .map_bank(map_bank),
      .map_row(map_row),
      .map_chunk(map_chunk)
  );

  // HANDSHAKES
  // A beat that closes a chunk needs the output register, any other beat only merges.
  assign out_accept = out_valid_q && (!out_send_q || rq_wr_ready[out_pc_q]);
  assign out_free = !out_valid_q || out_accept;
  assign s_axi_wready = init_ready && fill_valid_q &&
      ((fill_left_q != {RSD_AXI_LEN_W{1'b0}}) || out_free);
  assign beat = s_axi_wvalid && s_axi_wready;
  assign fill_end = beat && (fill_left_q == {RSD_AXI_LEN_W{1'b0}});
  assign chunk_take = chunk_valid && (!fill_valid_q || fill_end) && !(chunk_err && report_busy);

  // The AW queue takes a copy of the burst walker's ready. The walker's own ready shares gates
  // with its load enables, which put it several gates behind the late queue ready.
  assign cmd_ready = !chunk_valid || (chunk_take && chunk_last);

  // BEAT MERGE
  // Strobes outside the chunk's address columns are dropped as a guard against a bad master.
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < RSD_AXI_STRB_W; byte_index = byte_index + 1) begin : g_byte
      assign beat_strb[byte_index] = s_axi_wstrb[byte_index] && fill_cols_q[byte_index/COL_STRB_W];
      assign merged_strb[byte_index] = beat_strb[byte_index] || pack_strb_q[byte_index];
      assign merged_data[byte_index*8+:8] = beat_strb[byte_index] ?
          s_axi_wdata[byte_index*8+:8] : pack_data_q[byte_index*8+:8];
    end
  endgenerate

  genvar col;
  generate
    for (col = 0; col < RSD_CHUNK_COLS; col = col + 1) begin : g_col
      assign merged_mask[col] = |merged_strb[col*COL_STRB_W+:COL_STRB_W];
    end
  endgenerate

  // FILL STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_left_q <= {RSD_AXI_LEN_W{1'b0}};
      fill_pc_q <= 1'b0;
      fill_bank_q <= {RSD_BANK_W{1'b0}};
      fill_row_q <= {ROW_W{1'b0}};
      fill_chunk_q <= {RSD_CHUNK_W{1'b0}};
      fill_cols_q <= {RSD_CHUNK_COLS{1'b0}};
      fill_last_q <= 1'b0;
      fill_err_q <= 1'b0;
      fill_id_q <= {AXI_ID_W{1'b0}};
      pack_strb_q <= {RSD_AXI_STRB_W{1'b0}};
    end else begin
      if (!fill_valid_q || fill_end) begin
        fill_valid_q <= chunk_take;
      end
      if (chunk_take) begin
        fill_left_q <= chunk_beats_m1;
        fill_pc_q <= map_pc;
        fill_bank_q <= map_bank;
        fill_row_q <= map_row;
        fill_chunk_q <= map_chunk;
        fill_cols_q <= chunk_mask;
        fill_last_q <= chunk_last;
        fill_err_q <= chunk_err;
        fill_id_q <= chunk_id;
      end else if (beat) begin
        fill_left_q <= fill_left_q - 1'b1;
      end
      if (fill_end) begin
        pack_strb_q <= {RSD_AXI_STRB_W{1'b0}};
      end else if (beat) begin
        pack_strb_q <= merged_strb;
      end
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      pack_data_q <= merged_data;
    end
  end

  // OUTPUT CHUNK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_send_q <= 1'b0;
      out_pc_q <= 1'b0;
      out_bank_q <= {RSD_BANK_W{1'b0}};
      out_row_q <= {ROW_W{1'b0}};
      out_chunk_q <= {RSD_CHUNK_W{1'b0}};
      out_mask_q <= {RSD_CHUNK_COLS{1'b0}};
      out_strb_q <= {RSD_AXI_STRB_W{1'b0}};
      out_burst_last_q <= 1'b0;
      out_err_q <= 1'b0;
      out_id_q <= {AXI_ID_W{1'b0}};
    end else begin
      if (out_free) begin
        out_valid_q <= fill_end;
      end
      if (fill_end) begin
        out_send_q <= !fill_err_q && (|merged_mask);
        out_pc_q <= fill_pc_q;
        out_bank_q <= fill_bank_q;
        out_row_q <= fill_row_q;
        out_chunk_q <= fill_chunk_q;
        out_mask_q <= merged_mask;
        out_strb_q <= merged_strb;
        out_burst_last_q <= fill_last_q;
        out_err_q <= fill_err_q;
        out_id_q <= fill_id_q;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_end) begin
      out_data_q <= merged_data;
    end
  end

  genvar pc;
  generate
    for (pc = 0; pc < RSD_NUM_PC; pc = pc + 1) begin : g_valid
      assign axi_wr_valid[pc] = out_valid_q && out_send_q && (out_pc_q == (pc != 0));
    end
  endgenerate

  assign axi_wr_bank = out_bank_q;
  assign axi_wr_row = out_row_q;
  assign axi_wr_chunk = out_chunk_q;
  assign axi_wr_mask = out_mask_q;
  assign axi_wr_strb = out_strb_q;
  assign axi_wr_data = out_data_q;

  assign report_valid = chunk_take && chunk_err;
  assign report_addr = chunk_addr;

  assign resp_valid = out_accept && out_burst_last_q;
  assign resp_id = out_id_q;
  assign resp_err = out_err_q;

endmodule
