// Read and write data buffers with their port arbitration and the PHY write data path.
module rsd_rq_buf #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    axi_wr_en,
    axi_wr_new,
    axi_wr_entry,
    axi_wr_strb,
    axi_wr_data,
    rmw_copy_valid,
    rmw_copy_rentry,
    rmw_copy_wentry,
    rmw_copy_mask,
    fill_valid,
    fill_wentry,
    fill_rentry,
    fill_mask,
    axi_drain_valid,
    axi_drain_entry,
    rq_drain_grant,
    rq_drain_data,
    ret_valid,
    ret_entry,
    ret_pos,
    phy_rdata,
    rbuf_busy,
    copy_rbuf_wr_en,
    copy_rbuf_wr_addr,
    copy_rbuf_wr_data,
    copy_wbuf_rd_en,
    copy_wbuf_rd_addr,
    wbuf_busy,
    wbuf_data,
    sc_col_valid,
    sc_col_write,
    sc_col_entry,
    sc_col_pos,
    rq_wdata_valid,
    rq_wdata,
    wdata_owed
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = RSD_CHUNK_COLS;
  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer DATA_W = RSD_COL_DATA_W;
  localparam integer STRB_W = RSD_COL_BYTES;

  input wire clk;
  input wire rst_n;

  // AXI WRITE CHUNK OR MERGE
  input wire axi_wr_en;
  input wire axi_wr_new;  // new entry, so strobes are replaced rather than ORed
  input wire [ENTRY_W-1:0] axi_wr_entry;
  input wire [RSD_AXI_STRB_W-1:0] axi_wr_strb;
  input wire [RSD_AXI_DATA_W-1:0] axi_wr_data;

  // RMW FILL
  input wire rmw_copy_valid;
  input wire [ENTRY_W-1:0] rmw_copy_rentry;
  input wire [ENTRY_W-1:0] rmw_copy_wentry;
  input wire [COLS-1:0] rmw_copy_mask;
  output wire fill_valid;  // fill written into the write buffer this clock
  output wire [ENTRY_W-1:0] fill_wentry;
  output wire [ENTRY_W-1:0] fill_rentry;
  output wire [COLS-1:0] fill_mask;

  // R DRAIN
  input wire axi_drain_valid;
  input wire [ENTRY_W-1:0] axi_drain_entry;
  output wire rq_drain_grant;
  output wire [RSD_AXI_DATA_W-1:0] rq_drain_data;

  // DRAM READ DATA
  input wire [SLOTS-1:0] ret_valid;
  input wire [SLOTS*ENTRY_W-1:0] ret_entry;
  input wire [SLOTS*RSD_POS_W-1:0] ret_pos;
  input wire [SLOTS*DATA_W-1:0] phy_rdata;
  output wire [COLS-1:0] rbuf_busy;

  // FORWARDING COPIES
  input wire [COLS-1:0] copy_rbuf_wr_en;
  input wire [COLS*ENTRY_W-1:0] copy_rbuf_wr_addr;
  input wire [COLS*DATA_W-1:0] copy_rbuf_wr_data;
  input wire [COLS-1:0] copy_wbuf_rd_en;
  input wire [COLS*ENTRY_W-1:0] copy_wbuf_rd_addr;
  output wire [COLS-1:0] wbuf_busy;
  output wire [COLS*DATA_W-1:0] wbuf_data;

  // WRITE DATA TO THE PHY
  input wire [SLOTS-1:0] sc_col_valid;
  input wire [SLOTS-1:0] sc_col_write;
  input wire [SLOTS*ENTRY_W-1:0] sc_col_entry;
  input wire [SLOTS*RSD_POS_W-1:0] sc_col_pos;
  output wire [SLOTS-1:0] rq_wdata_valid;
  output wire [SLOTS*DATA_W-1:0] rq_wdata;
  output wire wdata_owed;

  integer slot;

  // RMW FILL STAGE
  reg fill_valid_q;
  reg [ENTRY_W-1:0] fill_wentry_q;
  reg [ENTRY_W-1:0] fill_rentry_q;
  reg [COLS-1:0] fill_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_wentry_q <= {ENTRY_W{1'b0}};
      fill_rentry_q <= {ENTRY_W{1'b0}};
      fill_mask_q   <= {COLS{1'b0}};
    end else begin
      fill_valid_q  <= rmw_copy_valid;
      fill_wentry_q <= rmw_copy_wentry;
      fill_rentry_q <= rmw_copy_rentry;
      fill_mask_q   <= rmw_copy_mask;
    end
  end

  assign fill_valid  = fill_valid_q;
  assign fill_wentry = fill_wentry_q;
  assign fill_rentry = fill_rentry_q;
  assign fill_mask   = fill_mask_q;

  // WR DATA STAGES
  // Stage 1 reads the write buffer the clock after the WR, and stage 2 drives
  // the RAM output onto the port, RSD_PHY_WDATA_LAT clocks after the WR.
  reg [SLOTS-1:0] wdata_s1_valid_q;
  reg [SLOTS*ENTRY_W-1:0] wdata_s1_entry_q;
  reg [SLOTS*RSD_POS_W-1:0] wdata_s1_pos_q;
  reg [SLOTS-1:0] wdata_s2_valid_q;
  reg [SLOTS*RSD_POS_W-1:0] wdata_s2_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_s1_valid_q <= {SLOTS{1'b0}};
      wdata_s1_entry_q <= {SLOTS * ENTRY_W{1'b0}};
      wdata_s1_pos_q   <= {SLOTS * RSD_POS_W{1'b0}};
      wdata_s2_valid_q <= {SLOTS{1'b0}};
      wdata_s2_pos_q   <= {SLOTS * RSD_POS_W{1'b0}};
    end else begin
      wdata_s1_valid_q <= sc_col_valid & sc_col_write;
      wdata_s1_entry_q <= sc_col_entry;
      wdata_s1_pos_q   <= sc_col_pos;
      wdata_s2_valid_q <= wdata_s1_valid_q;
      wdata_s2_pos_q   <= wdata_s1_pos_q;
    end
  end

  assign wdata_owed = |{wdata_s1_valid_q, wdata_s2_valid_q};

  // STROBE RAM
  // Byte strobes of every write entry, for the RMW fill mask.
  wire [RSD_AXI_STRB_W-1:0] strobe_rd_data;

  rsd_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(RSD_AXI_STRB_W)
  ) u_strobe_ram (
      .clk(clk),
      .wr_en(axi_wr_en),
      .wr_addr(axi_wr_entry),
      .wr_data(axi_wr_strb),
      .wr_mask(axi_wr_new ? {RSD_AXI_STRB_W{1'b1}} : axi_wr_strb),
      .rd_en(rmw_copy_valid),
      .rd_addr(rmw_copy_wentry),
      .rd_data(strobe_rd_data)
  );

  // READ BUFFER READ PORT
  // The RMW fill wins over the R drain.
  wire rbuf_rd_en;
  wire [ENTRY_W-1:0] rbuf_rd_addr;
  wire [COLS*DATA_W-1:0] rbuf_rd_data;

  assign rbuf_rd_en = rmw_copy_valid || axi_drain_valid;
  assign rbuf_rd_addr = rmw_copy_valid ? rmw_copy_rentry : axi_drain_entry;
  assign rq_drain_grant = axi_drain_valid && !rmw_copy_valid;
  assign rq_drain_data = rbuf_rd_data;

  genvar group;
  genvar byte_index;
  generate
    for (group = 0; group < COLS; group = group + 1) begin : g_group
      wire [DATA_W-1:0] axi_bit_mask;
      wire [DATA_W-1:0] fill_bit_mask;
      reg ret_here;
      reg [ENTRY_W-1:0] ret_addr;
      reg [DATA_W-1:0] ret_data;
      reg wdata_here;
      reg [ENTRY_W-1:0] wdata_addr;
      wire rbuf_wr_en;
      wire [ENTRY_W-1:0] rbuf_wr_addr;
      wire [DATA_W-1:0] rbuf_wr_data;
      wire wbuf_wr_en;
      wire [ENTRY_W-1:0] wbuf_wr_addr;
      wire [DATA_W-1:0] wbuf_wr_data;
      wire [DATA_W-1:0] wbuf_wr_mask;
      wire wbuf_rd_en;
      wire [ENTRY_W-1:0] wbuf_rd_addr;

      // STROBES TO BIT MASKS
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin : g_byte
        assign axi_bit_mask[byte_index*8+:8]  = {8{axi_wr_strb[group*STRB_W+byte_index]}};
        assign fill_bit_mask[byte_index*8+:8] = {8{!strobe_rd_data[group*STRB_W+byte_index]}};
      end

      // DRAM DATA FOR THIS POSITION
      always @(*) begin
        ret_here   = 1'b0;
        ret_addr   = {ENTRY_W{1'b0}};
        ret_data   = {DATA_W{1'b0}};
        wdata_here = 1'b0;
        wdata_addr = {ENTRY_W{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (ret_valid[slot] && (ret_pos[slot*RSD_POS_W+:RSD_POS_W] == group)) begin
            ret_here = 1'b1;
            ret_addr = ret_entry[slot*ENTRY_W+:ENTRY_W];
            ret_data = phy_rdata[slot*DATA_W+:DATA_W];
          end
          if (wdata_s1_valid_q[slot] && (wdata_s1_pos_q[slot*RSD_POS_W+:RSD_POS_W] == group)) begin
            wdata_here = 1'b1;
            wdata_addr = wdata_s1_entry_q[slot*ENTRY_W+:ENTRY_W];
          end
        end
      end

      assign rbuf_busy[group] = ret_here;
      assign wbuf_busy[group] = wdata_here;

      // READ BUFFER WRITE PORT
      // DRAM data cannot wait, so a forwarding copy writes only in a free clock.
      assign rbuf_wr_en = ret_here || copy_rbuf_wr_en[group];
      assign rbuf_wr_addr = ret_here ? ret_addr : copy_rbuf_wr_addr[group*ENTRY_W+:ENTRY_W];
      assign rbuf_wr_data = ret_here ? ret_data : copy_rbuf_wr_data[group*DATA_W+:DATA_W];

      rsd_ram_1r1w #(
          .DEPTH(QUEUE_DEPTH),
          .WIDTH(DATA_W),
          .FORCE_MACRO(1)
      ) u_rbuf (
          .clk(clk),
          .wr_en(rbuf_wr_en),
          .wr_addr(rbuf_wr_addr),
          .wr_data(rbuf_wr_data),
          .wr_mask({DATA_W{1'b1}}),
          .rd_en(rbuf_rd_en),
          .rd_addr(rbuf_rd_addr),
          .rd_data(rbuf_rd_data[group*DATA_W+:DATA_W])
      );

      // WRITE BUFFER WRITE PORT
      // The RMW fill wins; the AXI side is held off by its ready in that clock.
      assign wbuf_wr_en = (fill_valid_q && fill_mask_q[group]) || axi_wr_en;
      assign wbuf_wr_addr = fill_valid_q ? fill_wentry_q : axi_wr_entry;
      assign wbuf_wr_data = fill_valid_q ? rbuf_rd_data[group*DATA_W+:DATA_W] : axi_wr_data[group*DATA_W+:DATA_W];
      assign wbuf_wr_mask = fill_valid_q ? fill_bit_mask : axi_bit_mask;

      // WRITE BUFFER READ PORT
      assign wbuf_rd_en = wdata_here || copy_wbuf_rd_en[group];
      assign wbuf_rd_addr = wdata_here ? wdata_addr : copy_wbuf_rd_addr[group*ENTRY_W+:ENTRY_W];

      rsd_ram_1r1w #(
          .DEPTH(QUEUE_DEPTH),
          .WIDTH(DATA_W),
          .FORCE_MACRO(1)
      ) u_wbuf (
          .clk(clk),
          .wr_en(wbuf_wr_en),
          .wr_addr(wbuf_wr_addr),
          .wr_data(wbuf_wr_data),
          .wr_mask(wbuf_wr_mask),
          .rd_en(wbuf_rd_en),
          .rd_addr(wbuf_rd_addr),
          .rd_data(wbuf_data[group*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // WRITE DATA OUT
  reg [SLOTS*DATA_W-1:0] wdata_out;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      wdata_out[slot*DATA_W+:DATA_W] = wbuf_data[wdata_s2_pos_q[slot*RSD_POS_W+:RSD_POS_W]*DATA_W+:DATA_W];
    end
  end

  assign rq_wdata_valid = wdata_s2_valid_q;
  assign rq_wdata = wdata_out;

endmodule
