// Read drain that fetches picked chunks from the read buffers and sends their R beats.
module rsd_axi_rdrain #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer AXI_ID_W = 8
) (
    clk,
    rst_n,
    pick_enable,
    pick_valid,
    pick_index,
    pick_id,
    pick_beats_m1,
    pick_last,
    pick_err,
    axi_drain_valid,
    axi_drain_entry,
    rq_drain_grant,
    rq_drain_data,
    axi_free_valid,
    axi_free_entry,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer NUM_QUEUE_ENTRIES = RSD_NUM_PC * QUEUE_DEPTH;
  localparam integer INDEX_W = $clog2(NUM_QUEUE_ENTRIES + 4);
  localparam integer OUT_DEPTH = 4;  // covers the pick-to-pop credit loop at one chunk per clock
  localparam integer OUT_PTR_W = 2;
  localparam integer OUT_COUNT_W = OUT_PTR_W + 1;

  input wire clk;
  input wire rst_n;

  // PICK FROM THE REORDER LISTS
  output wire pick_enable;
  input wire pick_valid;
  input wire [INDEX_W-1:0] pick_index;
  input wire [AXI_ID_W-1:0] pick_id;
  input wire [RSD_AXI_LEN_W-1:0] pick_beats_m1;
  input wire pick_last;
  input wire pick_err;

  // READ BUFFER DRAIN AND FREE
  output wire [RSD_NUM_PC-1:0] axi_drain_valid;
  output wire [RSD_NUM_PC*ENTRY_W-1:0] axi_drain_entry;
  input wire [RSD_NUM_PC-1:0] rq_drain_grant;
  input wire [RSD_NUM_PC*RSD_AXI_DATA_W-1:0] rq_drain_data;
  output wire [RSD_NUM_PC-1:0] axi_free_valid;
  output wire [RSD_NUM_PC*ENTRY_W-1:0] axi_free_entry;

  // AXI4 READ DATA
  output wire [AXI_ID_W-1:0] s_axi_rid;
  output wire [RSD_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [RSD_AXI_RESP_W-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // REQUEST STAGE
  reg req_valid_q;
  reg req_pc_q;
  reg [ENTRY_W-1:0] req_entry_q;
  reg [AXI_ID_W-1:0] req_id_q;
  reg [RSD_AXI_LEN_W-1:0] req_beats_m1_q;
  reg req_last_q;
  reg req_err_q;

  // DATA STAGE
  reg data_valid_q;
  reg data_pc_q;
  reg [ENTRY_W-1:0] data_entry_q;
  reg [AXI_ID_W-1:0] data_id_q;
  reg [RSD_AXI_LEN_W-1:0] data_beats_m1_q;
  reg data_last_q;
  reg data_err_q;

  // OUTPUT FIFO
  reg [RSD_AXI_DATA_W-1:0] out_data_q[0:OUT_DEPTH-1];
  reg [AXI_ID_W-1:0] out_id_q[0:OUT_DEPTH-1];
  reg [RSD_AXI_LEN_W-1:0] out_beats_m1_q[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] out_last_q;
  reg [OUT_DEPTH-1:0] out_err_q;
  reg [OUT_PTR_W-1:0] out_head_q;
  reg [OUT_PTR_W-1:0] out_tail_q;
  reg [OUT_COUNT_W-1:0] out_count_q;
  reg [RSD_AXI_LEN_W-1:0] beat_q;

  wire pick_pc;
  wire [ENTRY_W-1:0] pick_entry;
  wire req_go;
  wire [OUT_COUNT_W:0] out_committed;
  wire beat_done;
  wire chunk_done;

  // PICK CREDIT
  // Every chunk between pick and output holds an output slot, so R backpressure never drops data.
  assign out_committed = {1'b0, out_count_q} + {{OUT_COUNT_W{1'b0}}, req_valid_q}
      + {{OUT_COUNT_W{1'b0}}, data_valid_q};
  assign req_go = req_valid_q && (req_err_q || rq_drain_grant[req_pc_q]);
  assign pick_enable = (!req_valid_q || req_go) && (out_committed < OUT_DEPTH[OUT_COUNT_W:0]);

  assign pick_pc = (pick_index >= QUEUE_DEPTH[INDEX_W-1:0]);
  assign pick_entry = pick_pc ? (pick_index[ENTRY_W-1:0] - QUEUE_DEPTH[ENTRY_W-1:0]) :
      pick_index[ENTRY_W-1:0];

  // REQUEST STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_pc_q <= 1'b0;
      req_entry_q <= {ENTRY_W{1'b0}};
      req_id_q <= {AXI_ID_W{1'b0}};
      req_beats_m1_q <= {RSD_AXI_LEN_W{1'b0}};
      req_last_q <= 1'b0;
      req_err_q <= 1'b0;
    end else if (!req_valid_q || req_go) begin
      req_valid_q <= pick_valid;
      if (pick_valid) begin
        req_pc_q <= pick_pc && !pick_err;
        req_entry_q <= pick_entry;
        req_id_q <= pick_id;
        req_beats_m1_q <= pick_beats_m1;
        req_last_q <= pick_last;
        req_err_q <= pick_err;
      end
    end
  end

  genvar pc;
  generate
    for (pc = 0; pc < RSD_NUM_PC; pc = pc + 1) begin : g_port
      assign axi_drain_valid[pc] = req_valid_q && !req_err_q && (req_pc_q == (pc != 0));
      assign axi_drain_entry[pc*ENTRY_W+:ENTRY_W] = req_entry_q;
      assign axi_free_valid[pc] = data_valid_q && !data_err_q && (data_pc_q == (pc != 0));
      assign axi_free_entry[pc*ENTRY_W+:ENTRY_W] = data_entry_q;
    end
  endgenerate

  // DATA STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_pc_q <= 1'b0;
      data_entry_q <= {ENTRY_W{1'b0}};
      data_id_q <= {AXI_ID_W{1'b0}};
      data_beats_m1_q <= {RSD_AXI_LEN_W{1'b0}};
      data_last_q <= 1'b0;
      data_err_q <= 1'b0;
    end else begin
      data_valid_q <= req_go;
      if (req_go) begin
        data_pc_q <= req_pc_q;
        data_entry_q <= req_entry_q;
        data_id_q <= req_id_q;
        data_beats_m1_q <= req_beats_m1_q;
        data_last_q <= req_last_q;
        data_err_q <= req_err_q;
      end
    end
  end

  // OUTPUT FIFO
  assign beat_done  = s_axi_rvalid && s_axi_rready;
  assign chunk_done = beat_done && (beat_q == out_beats_m1_q[out_head_q]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q <= {OUT_PTR_W{1'b0}};
      out_tail_q <= {OUT_PTR_W{1'b0}};
      out_count_q <= {OUT_COUNT_W{1'b0}};
      beat_q <= {RSD_AXI_LEN_W{1'b0}};
      out_last_q <= {OUT_DEPTH{1'b0}};
      out_err_q <= {OUT_DEPTH{1'b0}};
    end else begin
      if (data_valid_q) begin
        out_tail_q <= out_tail_q + 1'b1;
        out_last_q[out_tail_q] <= data_last_q;
        out_err_q[out_tail_q] <= data_err_q;
      end
      if (chunk_done) begin
        out_head_q <= out_head_q + 1'b1;
        beat_q <= {RSD_AXI_LEN_W{1'b0}};
      end else if (beat_done) begin
        beat_q <= beat_q + 1'b1;
      end
      out_count_q <= out_count_q + {{(OUT_COUNT_W - 1) {1'b0}}, data_valid_q}
          - {{(OUT_COUNT_W - 1) {1'b0}}, chunk_done};
    end
  end

  // Error chunks carry zero data.
  always @(posedge clk) begin
    if (data_valid_q) begin
      out_data_q[out_tail_q] <= data_err_q ? {RSD_AXI_DATA_W{1'b0}} :
          rq_drain_data[data_pc_q*RSD_AXI_DATA_W+:RSD_AXI_DATA_W];
      out_id_q[out_tail_q] <= data_id_q;
      out_beats_m1_q[out_tail_q] <= data_beats_m1_q;
    end
  end

  assign s_axi_rvalid = (out_count_q != {OUT_COUNT_W{1'b0}});
  assign s_axi_rdata = out_data_q[out_head_q];
  assign s_axi_rid = out_id_q[out_head_q];
  assign s_axi_rresp = out_err_q[out_head_q] ? RSD_RESP_DECERR : RSD_RESP_OKAY;
  assign s_axi_rlast = out_last_q[out_head_q] && (beat_q == out_beats_m1_q[out_head_q]);

endmodule
