// SCHEDULER
module rsd_sched_cover #(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH-1:0] rq_rd_hit,
    input logic [QUEUE_DEPTH-1:0] rq_rd_urgent,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_issue,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [QUEUE_DEPTH-1:0] rq_wr_hit,
    input logic [QUEUE_DEPTH-1:0] rq_wr_urgent,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [1:0] sc_col_ap,
    input logic [11:0] sc_col_bank,
    input logic sc_write_mode
);

  `include "rsd_timing.vh"

  localparam logic [2:0] CMD_ACT = 3'd0;
  localparam logic [2:0] CMD_MRS = 3'd5;

  // An ACT in the next clock breaks tFAW when four ACTs sit in this many clocks.
  localparam int FAW_CLOCKS = (RSD_TFAW_SL + 1) / 2 - 1;

  // COLUMN HISTORY
  logic [1:0] bg_q[2];
  logic [1:0] valid_q;
  logic last_write_q;
  logic last_known_q;
  logic [FAW_CLOCKS-1:0] act_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      bg_q[0] <= '0;
      bg_q[1] <= '0;
      last_write_q <= 1'b0;
      last_known_q <= 1'b0;
      act_history_q <= '0;
    end else begin
      valid_q <= sc_col_valid;
      bg_q[0] <= sc_col_bank[3:2];
      bg_q[1] <= sc_col_bank[9:8];
      if (|sc_col_valid) begin
        last_write_q <= sc_col_valid[0] ? sc_col_write[0] : sc_col_write[1];
        last_known_q <= 1'b1;
      end
      act_history_q <= {act_history_q[FAW_CLOCKS-2:0], sc_row_valid && sc_row_cmd == CMD_ACT};
    end
  end

  // BANK GROUP ACROSS CLOCKS
  logic group_again;
  always_comb begin
    group_again = 1'b0;
    for (int slot = 0; slot < 2; slot++)
      for (int previous = 0; previous < 2; previous++)
        if (sc_col_valid[slot] && valid_q[previous] && sc_col_bank[slot*6+2+:2] == bg_q[previous])
          group_again = 1'b1;
  end

  // ROW HITS BY BANK GROUP
  logic [3:0] group_hits[4];
  logic hit_waiting;
  logic one_group_busy;
  int groups_with_hits;
  always_comb begin
    for (int group = 0; group < 4; group++) group_hits[group] = '0;
    hit_waiting = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rq_rd_hit[entry] && |rq_rd_issue[entry*4+:4]) begin
        hit_waiting = 1'b1;
        for (int pos = 0; pos < 4; pos++)
          if (rq_rd_issue[entry*4+pos] && group_hits[rq_rd_bank[entry*6+2+:2]] != 4'hf)
            group_hits[rq_rd_bank[entry*6+2+:2]] += 4'd1;
      end
      if (rq_wr_hit[entry] && |rq_wr_issue[entry*4+:4]) hit_waiting = 1'b1;
    end
    groups_with_hits = 0;
    one_group_busy = 1'b0;
    for (int group = 0; group < 4; group++) begin
      if (group_hits[group] != 0) groups_with_hits++;
      if (group_hits[group] >= 2) one_group_busy = 1'b1;
    end
    if (groups_with_hits != 1) one_group_busy = 1'b0;
  end

  // COVER POINTS
  dual_slot_read :
  cover property (@(posedge clk) disable iff (!rst_n) &sc_col_valid && !(|sc_col_write));
  dual_slot_write :
  cover property (@(posedge clk) disable iff (!rst_n) &sc_col_valid && &sc_col_write);
  group_consecutive_clocks :
  cover property (@(posedge clk) disable iff (!rst_n) group_again);
  one_group_contention :
  cover property (@(posedge clk) disable iff (!rst_n) one_group_busy);
  one_group_both_slots :
  cover property (@(posedge clk) disable iff (!rst_n) one_group_busy && &sc_col_valid);
  turnaround_read_to_write :
  cover property (@(posedge clk) disable iff (!rst_n) |sc_col_valid && last_known_q && !last_write_q && |(sc_col_valid & sc_col_write));
  turnaround_write_to_read :
  cover property (@(posedge clk) disable iff (!rst_n) |sc_col_valid && last_known_q && last_write_q && |(sc_col_valid & ~sc_col_write));
  write_drain_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sc_write_mode));
  faw_full_hits_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(act_history_q) >= 4 && hit_waiting);
  auto_precharge :
  cover property (@(posedge clk) disable iff (!rst_n) |(sc_col_valid & sc_col_ap));
  urgent_read :
  cover property (@(posedge clk) disable iff (!rst_n) |rq_rd_urgent);
  urgent_write :
  cover property (@(posedge clk) disable iff (!rst_n) |rq_wr_urgent);
  mode_register_write :
  cover property (@(posedge clk) disable iff (!rst_n) sc_row_valid && sc_row_cmd == CMD_MRS);

endmodule

// READ/WRITE MODE SWITCHES
// The cause of a switch is not visible at the ports, so this module is bound
// to the switch terms inside rsd_sched. A rename there breaks the build.
module rsd_sched_mode_cover (
    input logic clk,
    input logic rst_n,
    input logic to_write,
    input logic to_read,
    input logic rd_live,
    input logic wr_live,
    input logic rd_urgent_live,
    input logic wr_urgent_live
);

  mode_write_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) to_write && wr_urgent_live && !rd_urgent_live);
  mode_write_alternate :
  cover property (@(posedge clk) disable iff (!rst_n) to_write && wr_urgent_live && rd_urgent_live);
  mode_write_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) to_write && !wr_urgent_live && rd_live);
  mode_write_no_reads :
  cover property (@(posedge clk) disable iff (!rst_n) to_write && !wr_urgent_live && !rd_live);
  mode_read_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) to_read && rd_urgent_live && !wr_urgent_live);
  mode_read_alternate :
  cover property (@(posedge clk) disable iff (!rst_n) to_read && rd_urgent_live && wr_urgent_live);
  mode_read_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) to_read && !rd_urgent_live && wr_live);
  mode_read_no_writes :
  cover property (@(posedge clk) disable iff (!rst_n) to_read && !rd_urgent_live && !wr_live);

endmodule

// REQUEST QUEUES
module rsd_rq_cover #(
    parameter int QUEUE_DEPTH = 32,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic rq_rd_ready,
    input logic rq_wr_ready,
    input logic axi_wr_valid,
    input logic [5:0] axi_wr_bank,
    input logic [ROW_W-1:0] axi_wr_row,
    input logic [2:0] axi_wr_chunk,
    input logic [3:0] axi_wr_mask,
    input logic [127:0] axi_wr_strb,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*ROW_W-1:0] rq_rd_row,
    input logic [QUEUE_DEPTH*3-1:0] rq_rd_chunk,
    input logic [3:0] rq_hold_pos,
    input logic [7:0] rq_stat_forward,
    input logic rq_stat_merge
);

  localparam int FULL_CLOCKS = 16;

  // Reset clears the queue ports at once, so fullness is kept by a register
  // outside reset and read in the first clock of reset.
  logic [4:0] full_clocks_q = '0;
  always_ff @(posedge clk) begin
    if (!rst_n || (rq_rd_ready && rq_wr_ready)) full_clocks_q <= '0;
    else if (full_clocks_q != 5'd31) full_clocks_q <= full_clocks_q + 5'd1;
  end

  // PARTIAL WRITE ON A WAITING READ
  logic partial_on_read;
  always_comb begin
    partial_on_read = 1'b0;
    for (int column = 0; column < 4; column++)
      if (axi_wr_mask[column] && !(&axi_wr_strb[column*32+:32]))
        for (int entry = 0; entry < QUEUE_DEPTH; entry++)
          if (rq_rd_pend[entry*4+column] && rq_rd_bank[entry*6+:6] == axi_wr_bank &&
              rq_rd_row[entry*ROW_W+:ROW_W] == axi_wr_row && rq_rd_chunk[entry*3+:3] == axi_wr_chunk)
            partial_on_read = 1'b1;
  end

  forward_copy :
  cover property (@(posedge clk) disable iff (!rst_n) |rq_stat_forward);
  write_merge :
  cover property (@(posedge clk) disable iff (!rst_n) rq_stat_merge);
  held_column_position :
  cover property (@(posedge clk) disable iff (!rst_n) |rq_hold_pos);
  reset_full_queue :
  cover property (@(posedge clk) !rst_n && int'(full_clocks_q) >= FULL_CLOCKS);
  partial_write_on_read :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wr_valid && rq_wr_ready && partial_on_read);

endmodule

// READ-MERGE-WRITE
module rsd_rmw_cover (
    input logic clk,
    input logic rst_n,
    input logic rmw_copy_valid,
    input logic rmw_stat_start
);

  rmw_start :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_stat_start);
  rmw_merge_copy :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_copy_valid);

endmodule

// AXI SLAVE
module rsd_axi_cover (
    input logic clk,
    input logic rst_n,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic s_axi_rlast,
    input logic axi_decerr
);

  `include "rsd_defs.vh"

  // OUTSTANDING COUNTS
  int reads_q;
  int writes_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= 0;
      writes_q <= 0;
    end else begin
      reads_q <= reads_q + int'(s_axi_arvalid && s_axi_arready) - int'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
      writes_q <= writes_q + int'(s_axi_awvalid && s_axi_awready) - int'(s_axi_bvalid && s_axi_bready);
    end
  end

  decode_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_decerr);
  read_limit :
  cover property (@(posedge clk) disable iff (!rst_n) reads_q == RSD_MAX_READS && s_axi_arvalid);
  write_limit :
  cover property (@(posedge clk) disable iff (!rst_n) writes_q == RSD_MAX_WRITES && s_axi_awvalid);

endmodule

// REORDER LISTS
module rsd_axi_rob_cover #(
    parameter int AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic link_valid,
    input logic [AXI_ID_W-1:0] link_id,
    input logic pick_enable,
    input logic pick_valid,
    input logic [AXI_ID_W-1:0] pick_id
);

  // LINKED CHUNKS PER ID
  int listed_q[1 << AXI_ID_W];
  logic picked;
  assign picked = pick_enable && pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < (1 << AXI_ID_W); id++) listed_q[id] <= 0;
    end else begin
      for (int id = 0; id < (1 << AXI_ID_W); id++)
        listed_q[id] <= listed_q[id] + int'(link_valid && int'(link_id) == id) - int'(picked && int'(pick_id) == id);
    end
  end

  // The new chunk links behind the only chunk of its ID while the drain picks it.
  reorder_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_valid && picked && link_id == pick_id && listed_q[pick_id] == 1);

endmodule

// REFRESH
module rsd_ref_cover #(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_ref_enable,
    input logic [QUEUE_DEPTH*4-1:0] rq_rd_pend,
    input logic [QUEUE_DEPTH*6-1:0] rq_rd_bank,
    input logic [QUEUE_DEPTH*4-1:0] rq_wr_pend,
    input logic [QUEUE_DEPTH*6-1:0] rq_wr_bank,
    input logic [5:0] sc_ref_bank,
    input logic sc_ref_ack,
    input logic [2:0] sc_ref_cmd,
    input logic ref_req_forced,
    input logic [1:0] ref_rate,
    input logic ref_in_sr
);

  localparam logic [2:0] CMD_PRE = 3'd1;
  localparam logic [2:0] CMD_PREA = 3'd2;
  localparam logic [2:0] CMD_REFPB = 3'd3;
  localparam logic [2:0] CMD_REFAB = 3'd4;
  localparam logic [2:0] CMD_SRE = 3'd6;
  localparam logic [2:0] CMD_SRX = 3'd7;
  localparam logic [1:0] RATE_1X = 2'd0;
  localparam logic [1:0] RATE_2X = 2'd1;
  localparam logic [1:0] RATE_4X = 2'd2;

  // REQUESTS QUEUED FOR THE REFRESHED BANK
  logic bank_queued;
  always_comb begin
    bank_queued = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (|rq_rd_pend[entry*4+:4] && rq_rd_bank[entry*6+:6] == sc_ref_bank) bank_queued = 1'b1;
      if (|rq_wr_pend[entry*4+:4] && rq_wr_bank[entry*6+:6] == sc_ref_bank) bank_queued = 1'b1;
    end
  end

  refpb_unforced :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_REFPB && !ref_req_forced);
  refpb_forced :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_REFPB && ref_req_forced);
  refab_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_REFAB);
  forced_precharge :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_PRE && ref_req_forced);
  forced_refresh_busy_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
    sc_ref_ack && sc_ref_cmd == CMD_REFPB && ref_req_forced && bank_queued);
  rate_1x :
  cover property (@(posedge clk) disable iff (!rst_n) init_ref_enable && ref_rate == RATE_1X);
  rate_2x :
  cover property (@(posedge clk) disable iff (!rst_n) init_ref_enable && ref_rate == RATE_2X);
  rate_4x :
  cover property (@(posedge clk) disable iff (!rst_n) init_ref_enable && ref_rate == RATE_4X);
  rate_falls :
  cover property (@(posedge clk) disable iff (!rst_n) ref_rate < $past(ref_rate));
  self_refresh_entry :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ref_in_sr));
  self_refresh_exit :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ref_in_sr));
  refresh_pre :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_PRE);
  refresh_prea :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_PREA);
  refresh_sre :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_SRE);
  refresh_srx :
  cover property (@(posedge clk) disable iff (!rst_n) sc_ref_ack && sc_ref_cmd == CMD_SRX);

endmodule

// INITIALIZATION AND UPDATES
module rsd_init_cover (
    input logic clk,
    input logic rst_n,
    input logic phy_update_req,
    input logic phy_update_ack,
    input logic ctrl_update_req,
    input logic ctrl_update_ack,
    input logic [1:0] pc_init_ack,
    input logic [2:0] init_req_cmd,
    input logic init_ready
);

  localparam logic [2:0] CMD_PREA = 3'd2;
  localparam logic [2:0] CMD_REFAB = 3'd4;
  localparam logic [2:0] CMD_MRS = 3'd5;

  init_complete :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(init_ready));
  phy_update :
  cover property (@(posedge clk) disable iff (!rst_n) phy_update_req && $rose(phy_update_ack));
  controller_update :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_update_req && ctrl_update_ack);
  init_table_prea :
  cover property (@(posedge clk) disable iff (!rst_n) |pc_init_ack && init_req_cmd == CMD_PREA);
  init_table_refab :
  cover property (@(posedge clk) disable iff (!rst_n) |pc_init_ack && init_req_cmd == CMD_REFAB);
  init_table_mrs :
  cover property (@(posedge clk) disable iff (!rst_n) |pc_init_ack && init_req_cmd == CMD_MRS);

endmodule

// REGISTERS
module rsd_csr_cover (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pslverr
);

  apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pslverr);

endmodule

bind rsd_sched rsd_sched_cover #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_rsd_sched_cover (.*);
bind rsd_sched rsd_sched_mode_cover u_rsd_sched_mode_cover (
    .clk(clk),
    .rst_n(rst_n),
    .to_write(to_write),
    .to_read(to_read),
    .rd_live(rd_live),
    .wr_live(wr_live),
    .rd_urgent_live(rd_urgent_live),
    .wr_urgent_live(wr_urgent_live)
);
bind rsd_rq rsd_rq_cover #(.QUEUE_DEPTH(QUEUE_DEPTH), .ROW_W(ROW_W)) u_rsd_rq_cover (.*);
bind rsd_rmw rsd_rmw_cover u_rsd_rmw_cover (.*);
bind rsd_axi rsd_axi_cover u_rsd_axi_cover (.*);
bind rsd_axi_rob rsd_axi_rob_cover #(.AXI_ID_W(AXI_ID_W)) u_rsd_axi_rob_cover (.*);
bind rsd_ref rsd_ref_cover #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_rsd_ref_cover (.*);
bind rsd_init rsd_init_cover u_rsd_init_cover (.*);
bind rsd_csr rsd_csr_cover u_rsd_csr_cover (.*);
