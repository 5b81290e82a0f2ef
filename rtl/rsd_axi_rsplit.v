// Read splitter that sends one mapped chunk per clock to the pseudo-channel read queues.
module rsd_axi_rsplit #(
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
    axi_rd_valid,
    axi_rd_bank,
    axi_rd_row,
    axi_rd_chunk,
    axi_rd_mask,
    rq_rd_ready,
    err_slot_free,
    report_busy,
    link_valid,
    link_pc,
    link_err,
    link_id,
    link_beats_m1,
    link_last,
    report_valid,
    report_addr
);

  `include "rsd_defs.vh"

  input wire clk;
  input wire rst_n;

  // AR QUEUE HEAD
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

  // READ CHUNK TO A PC QUEUE
  output wire [RSD_NUM_PC-1:0] axi_rd_valid;
  output wire [RSD_BANK_W-1:0] axi_rd_bank;
  output wire [ROW_W-1:0] axi_rd_row;
  output wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  output wire [RSD_CHUNK_COLS-1:0] axi_rd_mask;
  input wire [RSD_NUM_PC-1:0] rq_rd_ready;

  // REORDER LINK
  input wire err_slot_free;
  input wire report_busy;
  output wire link_valid;
  output wire link_pc;
  output wire link_err;
  output wire [AXI_ID_W-1:0] link_id;
  output wire [RSD_AXI_LEN_W-1:0] link_beats_m1;
  output wire link_last;

  // DECODE ERROR
  output wire report_valid;
  output wire [RSD_AXI_ADDR_W-1:0] report_addr;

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

  reg out_valid_q;
  reg out_pc_q;
  reg [RSD_BANK_W-1:0] out_bank_q;
  reg [ROW_W-1:0] out_row_q;
  reg [RSD_CHUNK_W-1:0] out_chunk_q;
  reg [RSD_CHUNK_COLS-1:0] out_mask_q;
  reg [AXI_ID_W-1:0] out_id_q;
  reg [RSD_AXI_LEN_W-1:0] out_beats_m1_q;
  reg out_last_q;
  reg out_err_q;
  reg [RSD_AXI_ADDR_W-1:0] out_addr_q;

  wire out_accept;

  // CUT AND MAP
  rsd_axi_burst #(
      .NUM_BANKS(NUM_BANKS),
      .AXI_ID_W (AXI_ID_W)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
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

  // OUTPUT CHUNK
  // An error chunk needs a free error slot and a free report register instead of a queue entry.
  assign out_accept = out_valid_q &&
      (out_err_q ? (err_slot_free && !report_busy) : rq_rd_ready[out_pc_q]);
  assign chunk_take = chunk_valid && (!out_valid_q || out_accept);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || out_accept) begin
      out_valid_q <= chunk_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pc_q <= 1'b0;
      out_bank_q <= {RSD_BANK_W{1'b0}};
      out_row_q <= {ROW_W{1'b0}};
      out_chunk_q <= {RSD_CHUNK_W{1'b0}};
      out_mask_q <= {RSD_CHUNK_COLS{1'b0}};
      out_id_q <= {AXI_ID_W{1'b0}};
      out_beats_m1_q <= {RSD_AXI_LEN_W{1'b0}};
      out_last_q <= 1'b0;
      out_err_q <= 1'b0;
      out_addr_q <= {RSD_AXI_ADDR_W{1'b0}};
    end else if (chunk_take) begin
      out_pc_q <= map_pc;
      out_bank_q <= map_bank;
      out_row_q <= map_row;
      out_chunk_q <= map_chunk;
      out_mask_q <= chunk_mask;
      out_id_q <= chunk_id;
      out_beats_m1_q <= chunk_beats_m1;
      out_last_q <= chunk_last;
      out_err_q <= chunk_err;
      out_addr_q <= chunk_addr;
    end
  end

  genvar pc;
  generate
    for (pc = 0; pc < RSD_NUM_PC; pc = pc + 1) begin : g_valid
      assign axi_rd_valid[pc] = out_valid_q && !out_err_q && (out_pc_q == (pc != 0));
    end
  endgenerate

  assign axi_rd_bank = out_bank_q;
  assign axi_rd_row = out_row_q;
  assign axi_rd_chunk = out_chunk_q;
  assign axi_rd_mask = out_mask_q;

  assign link_valid = out_accept;
  assign link_pc = out_pc_q;
  assign link_err = out_err_q;
  assign link_id = out_id_q;
  assign link_beats_m1 = out_beats_m1_q;
  assign link_last = out_last_q;

  assign report_valid = out_accept && out_err_q;
  assign report_addr = out_addr_q;

endmodule
