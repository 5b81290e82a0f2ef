module rsd_axi_checker #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32,
    parameter int AXI_ID_W = 8,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic init_ready,

    input logic [AXI_ID_W-1:0] awid,
    input logic [31:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    input logic awready,
    input logic [1023:0] wdata,
    input logic [127:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [31:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [1023:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready,

    input logic [  1:0] axi_rd_valid,
    input logic [  5:0] axi_rd_bank,
    input logic [  1:0] axi_wr_valid,
    input logic [  5:0] axi_wr_bank,
    input logic [  3:0] axi_wr_mask,
    input logic [127:0] axi_wr_strb,
    input logic [  1:0] axi_drain_valid,
    input logic [  1:0] axi_free_valid,

    // request queues and response queues
    input logic [$clog2(128):0] ar_ram_count,
    input logic ar_read_pending,
    input logic [2:0] ar_prefetch_count,
    input logic [$clog2(64):0] aw_ram_count,
    input logic aw_read_pending,
    input logic [2:0] aw_prefetch_count,
    input logic [6:0] b_count,
    input logic [2:0] r_out_count,
    input logic r_req_valid,
    input logic r_data_valid,
    input logic [7:0] w_fill_left,
    input logic w_fill_last,

    // reorder lists
    input logic link_valid,
    input logic [$clog2(2*QUEUE_DEPTH+4)-1:0] link_index,
    input logic [AXI_ID_W-1:0] link_id,
    input logic pick_valid,
    input logic [$clog2(2*QUEUE_DEPTH+4)-1:0] pick_index,
    input logic [2*QUEUE_DEPTH+3:0] head,
    input logic [(1<<AXI_ID_W)-1:0] tail_valid,
    input logic release_valid,
    input logic [2*QUEUE_DEPTH+3:0] release_onehot
);

  localparam int NUM_ENTRIES = 2 * QUEUE_DEPTH + 4;
  localparam int NUM_SIDS = (NUM_BANKS < 16) ? 1 : NUM_BANKS / 16;
  localparam int NUM_IDS = 1 << AXI_ID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI INPUT HANDSHAKES
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // A burst inside one 4 KB page keeps one SID, so a burst is mapped or unmapped as a whole.
  a_ar_page :
  assert property (arvalid && arburst == 2'd1 |->
      ((araddr & 32'hfff) >> arsize) + arlen < (33'h1000 >> arsize));
  a_aw_page :
  assert property (awvalid && awburst == 2'd1 |->
      ((awaddr & 32'hfff) >> awsize) + awlen < (33'h1000 >> awsize));
  a_ar_wrap :
  assert property (arvalid && arburst == 2'd2 |->
      arlen inside {8'd1, 8'd3, 8'd7, 8'd15} && (araddr & ((32'd1 << arsize) - 1)) == 0);
  a_aw_wrap :
  assert property (awvalid && awburst == 2'd2 |->
      awlen inside {8'd1, 8'd3, 8'd7, 8'd15} && (awaddr & ((32'd1 << awsize) - 1)) == 0);
  a_w_last :
  assert property (wvalid && wready |-> wlast == (w_fill_left == 0 && w_fill_last));
  a_ar_burst :
  assert property (arvalid |-> arburst != 2'd3);
  a_aw_burst :
  assert property (awvalid |-> awburst != 2'd3);

  // AXI OUTPUT HANDSHAKES
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}));
  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}));

  // READY GATING
  a_ready_init :
  assert property (!init_ready |-> !awready && !wready && !arready);
  a_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !awready && !wready && !arready);

  // QUEUE INTERFACE
  a_rd_onehot :
  assert property ($onehot0(axi_rd_valid));
  a_wr_onehot :
  assert property ($onehot0(axi_wr_valid));
  a_drain_onehot :
  assert property ($onehot0(axi_drain_valid));
  a_free_onehot :
  assert property ($onehot0(axi_free_valid));
  a_rd_mapped :
  assert property (|axi_rd_valid |-> axi_rd_bank[5:4] < NUM_SIDS);
  a_wr_mapped :
  assert property (|axi_wr_valid |-> axi_wr_bank[5:4] < NUM_SIDS);
  a_wr_mask :
  assert property (|axi_wr_valid |-> axi_wr_mask != 4'd0 && axi_wr_mask == {
      |axi_wr_strb[127:96], |axi_wr_strb[95:64], |axi_wr_strb[63:32], |axi_wr_strb[31:0]});

  // FIFO BOUNDS
  a_ar_fifo :
  assert property (ar_ram_count + ar_read_pending + ar_prefetch_count <= 128);
  a_ar_prefetch :
  assert property (ar_prefetch_count + ar_read_pending <= 4);
  a_aw_fifo :
  assert property (aw_ram_count + aw_read_pending + aw_prefetch_count <= 64);
  a_aw_prefetch :
  assert property (aw_prefetch_count + aw_read_pending <= 4);
  a_b_fifo :
  assert property (b_count <= 64);
  a_b_valid :
  assert property (bvalid == (b_count != 0));
  a_r_fifo :
  assert property (r_out_count + r_req_valid + r_data_valid <= 4);
  a_r_valid :
  assert property (rvalid == (r_out_count != 0));

  // OUTSTANDING LIMITS
  int reads_out;
  int writes_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out  <= 0;
      writes_out <= 0;
    end else begin
      reads_out  <= reads_out + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_out <= writes_out + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  a_reads_limit :
  assert property (reads_out <= 128 && reads_out >= 0);
  a_writes_limit :
  assert property (writes_out <= 64 && writes_out >= 0);
  a_ar_stop :
  assert property (reads_out == 128 |-> !arready);
  a_aw_stop :
  assert property (writes_out == 64 |-> !awready);

  // REORDER LISTS
  logic [NUM_ENTRIES-1:0] member;
  logic [AXI_ID_W-1:0] member_id[NUM_ENTRIES];
  logic one_head_ok;
  logic tail_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member <= '0;
    end else begin
      if (pick_valid) member[pick_index] <= 1'b0;
      if (link_valid) begin
        member[link_index] <= 1'b1;
        member_id[link_index] <= link_id;
      end
    end
  end

  always_comb begin
    logic [NUM_IDS-1:0] nonempty;
    int heads;
    one_head_ok = 1'b1;
    nonempty = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (member[i]) begin
        nonempty[member_id[i]] = 1'b1;
        heads = 0;
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if (member[j] && head[j] && member_id[j] == member_id[i]) heads++;
        end
        if (heads != 1) one_head_ok = 1'b0;
      end
      if (head[i] && !member[i]) one_head_ok = 1'b0;
    end
    tail_ok = (nonempty == tail_valid);
  end

  a_rob_one_head :
  assert property (one_head_ok);
  a_rob_tail :
  assert property (tail_ok);
  a_rob_pick_head :
  assert property (pick_valid |-> member[pick_index] && head[pick_index]);
  a_rob_link_free :
  assert property (link_valid |-> !member[link_index]);
  // The list updates find the pick again apart from the select trees that drive the pick outputs.
  a_rob_release_valid :
  assert property (release_valid == pick_valid);
  a_rob_release_onehot :
  assert property (pick_valid |-> release_onehot == NUM_ENTRIES'(1) << pick_index);

endmodule

bind rsd_axi rsd_axi_checker #(
    .NUM_BANKS(NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .AXI_ID_W(AXI_ID_W),
    .ROW_W(ROW_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_ready(init_ready),
    .awid(s_axi_awid),
    .awaddr(s_axi_awaddr),
    .awlen(s_axi_awlen),
    .awsize(s_axi_awsize),
    .awburst(s_axi_awburst),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata(s_axi_wdata),
    .wstrb(s_axi_wstrb),
    .wlast(s_axi_wlast),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .bid(s_axi_bid),
    .bresp(s_axi_bresp),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .arid(s_axi_arid),
    .araddr(s_axi_araddr),
    .arlen(s_axi_arlen),
    .arsize(s_axi_arsize),
    .arburst(s_axi_arburst),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid(s_axi_rid),
    .rdata(s_axi_rdata),
    .rresp(s_axi_rresp),
    .rlast(s_axi_rlast),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready),
    .axi_rd_valid(axi_rd_valid),
    .axi_rd_bank(axi_rd_bank),
    .axi_wr_valid(axi_wr_valid),
    .axi_wr_bank(axi_wr_bank),
    .axi_wr_mask(axi_wr_mask),
    .axi_wr_strb(axi_wr_strb),
    .axi_drain_valid(axi_drain_valid),
    .axi_free_valid(axi_free_valid),
    .ar_ram_count(u_ar_fifo.ram_count_q),
    .ar_read_pending(u_ar_fifo.read_pending_q),
    .ar_prefetch_count(u_ar_fifo.pf_count_q),
    .aw_ram_count(u_aw_fifo.ram_count_q),
    .aw_read_pending(u_aw_fifo.read_pending_q),
    .aw_prefetch_count(u_aw_fifo.pf_count_q),
    .b_count(u_bresp.resp_count_q),
    .r_out_count(u_rdrain.out_count_q),
    .r_req_valid(u_rdrain.req_valid_q),
    .r_data_valid(u_rdrain.data_valid_q),
    .w_fill_left(u_wsplit.fill_left_q),
    .w_fill_last(u_wsplit.fill_last_q),
    .link_valid(u_rob.link_valid_q),
    .link_index(u_rob.link_index_q),
    .link_id(u_rob.link_id_q),
    .pick_valid(u_rob.pick_valid),
    .pick_index(u_rob.pick_index),
    .head(u_rob.head_q),
    .tail_valid(u_rob.tail_valid_q),
    .release_valid(u_rob.release_valid),
    .release_onehot(u_rob.pick_onehot)
);
