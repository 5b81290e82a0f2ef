// Age cap of every queue entry, measured from the port events that the specification names.
module rsd_age_checker #(
    parameter int QUEUE_DEPTH = 32,
    parameter int TIMER_W = 9,
    parameter int AGE_W = 14
) (
    input logic clk,
    input logic rst_n,
    input logic [AGE_W-1:0] cfg_age_cap,
    input logic [TIMER_W-1:0] cfg_t_xs,
    input logic [23:0] cfg_update_interval,

    // TIMINGS THE SERVICE TIME DEPENDS ON, IN SLOTS
    input logic [TIMER_W-1:0] cfg_t_rcd,
    input logic [TIMER_W-1:0] cfg_t_rp,
    input logic [TIMER_W-1:0] cfg_t_ras,
    input logic [TIMER_W-1:0] cfg_t_rc,
    input logic [TIMER_W-1:0] cfg_t_rrdl,
    input logic [TIMER_W-1:0] cfg_t_faw,
    input logic [TIMER_W-1:0] cfg_t_ccdl,
    input logic [TIMER_W-1:0] cfg_t_rtp,
    input logic [TIMER_W-1:0] cfg_t_rd2wr,
    input logic [TIMER_W-1:0] cfg_t_wr2rdl,
    input logic [TIMER_W-1:0] cfg_t_wr2pre,
    input logic [TIMER_W-1:0] cfg_t_rfcpb,
    input logic [TIMER_W-1:0] cfg_t_rfcab,
    input logic [TIMER_W-1:0] cfg_t_rrefd,
    input logic [12:0] cfg_t_refi,

    // UPDATE HANDSHAKES AT THE PORT
    input logic phy_update_req,
    input logic phy_update_ack,
    input logic ctrl_update_req,

    // ROW SLOT OF THIS PC
    input logic phy_row_valid,
    input logic [2:0] phy_row_cmd,

    // QUEUE EVENTS OF THIS PC
    input logic rd_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rd_entry,
    input logic rmw_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rmw_entry,
    input logic wr_take,
    input logic [$clog2(QUEUE_DEPTH)-1:0] wr_entry,
    input logic [QUEUE_DEPTH-1:0] rd_valid,
    input logic [QUEUE_DEPTH*4-1:0] rd_pend,
    input logic [QUEUE_DEPTH-1:0] wr_valid,
    input logic [QUEUE_DEPTH*4-1:0] wr_pend
);

  import rsd_tb_pkg::*;

  `include "rsd_defs.vh"
  `include "rsd_regs.vh"

  localparam int COLS = 4;
  localparam logic [2:0] CMD_SRE = 3'd6;
  localparam logic [2:0] CMD_SRX = 3'd7;

  // EXCLUDED CLOCKS
  // Self-refresh runs from the clock after SRE to the last clock of tXS after SRX. tXS is in slots,
  // two to a clock, rounded up.
  logic in_sr_q;
  int xs_left_q;
  logic update_clock;
  logic sr_clock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sr_q   <= 1'b0;
      xs_left_q <= 0;
    end else begin
      if (phy_row_valid && phy_row_cmd == CMD_SRE) in_sr_q <= 1'b1;
      if (phy_row_valid && phy_row_cmd == CMD_SRX) begin
        in_sr_q   <= 1'b0;
        xs_left_q <= (int'(cfg_t_xs) + 1) / 2;
      end else if (xs_left_q > 0) begin
        xs_left_q <= xs_left_q - 1;
      end
    end
  end

  assign update_clock = phy_update_req || phy_update_ack || ctrl_update_req;
  assign sr_clock = in_sr_q || (phy_row_valid && phy_row_cmd == CMD_SRX) || xs_left_q > 0;

  // WAIT COUNTS
  // counted_q is the number of counted clocks so far. An entry records it at acceptance, one
  // clock on, so its wait counts the clocks after the acceptance clock.
  longint counted_q;
  longint rd_start[QUEUE_DEPTH];
  longint wr_start[QUEUE_DEPTH];
  longint rd_raw[QUEUE_DEPTH];
  longint wr_raw[QUEUE_DEPTH];
  longint clock_q;
  longint next_count;
  longint wait_max;
  logic [QUEUE_DEPTH-1:0] rd_over;
  logic [QUEUE_DEPTH-1:0] wr_over;

  // SERVICE TIME
  // S of the specification from the timing registers, or -1 when no tick count up to 32 closes
  // the sum. The bound holds only for a cap of at least S, an UPDATE_INTERVAL of zero or at least
  // S, and a timing set in which one chunk fits the reach of a window. An entry that waits through
  // any clock without a bound is left out, because a test may set a short cap on purpose to raise
  // the error bit.
  localparam int WINDOW = 32;
  localparam int WINDOW_REACH = 30;
  localparam int QUIESCE = 96;

  function automatic int half(int slots);
    return (slots + 1) / 2;
  endfunction

  function automatic int most(int a, int b);
    return a > b ? a : b;
  endfunction

  int service;
  bit reach_ok;

  always_comb begin
    int span, precharge, read_open, write_open, row_floor, pair, bank_free, tick_cost, base;
    span = int'(cfg_t_rcd) + 3 * int'(cfg_t_ccdl);
    precharge = half(most(int'(cfg_t_rp), 6));
    read_open = half(most(int'(cfg_t_ras), span + int'(cfg_t_rtp)));
    write_open = half(most(int'(cfg_t_ras), span + int'(cfg_t_wr2pre)));
    row_floor = most(half(int'(cfg_t_rc)), half(most(int'(cfg_t_rrdl), int'(cfg_t_faw))));
    pair = most(row_floor, read_open + precharge) + most(row_floor, write_open + precharge) +
        2 * half(most(int'(cfg_t_wr2rdl), int'(cfg_t_rd2wr)));
    bank_free = most(half(int'(cfg_t_rc)), most(read_open, write_open) + precharge);
    tick_cost = bank_free + half(int'(cfg_t_rfcpb)) + WINDOW;
    base = QUEUE_DEPTH * most(pair, 2 * WINDOW) + bank_free + 2 * half(int'(cfg_t_rfcab)) + WINDOW +
        half(int'(cfg_t_rrefd)) + 1 + 2 * QUIESCE;
    reach_ok = most(half(most(int'(cfg_t_ras), most(int'(cfg_t_rtp), int'(cfg_t_wr2pre)))) + precharge,
                    half(int'(cfg_t_rc))) + half(span) <= WINDOW_REACH;
    service = -1;
    for (int ticks = 32; ticks >= 1; ticks--) begin
      if (base + tick_cost * ticks < (int'(cfg_t_refi) >> 3) * ticks) service = base + tick_cost * ticks;
    end
  end

  logic bound_holds;
  logic [QUEUE_DEPTH-1:0] rd_exempt_q;
  logic [QUEUE_DEPTH-1:0] wr_exempt_q;

  assign bound_holds = service >= 0 && longint'(cfg_age_cap) >= longint'(service) && reach_ok &&
      (cfg_update_interval == 0 || longint'(cfg_update_interval) >= longint'(service));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_exempt_q <= '0;
      wr_exempt_q <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (!bound_holds) begin
          rd_exempt_q[entry] <= 1'b1;
          wr_exempt_q[entry] <= 1'b1;
        end else begin
          if ((rd_take && rd_entry == entry) || (rmw_take && rmw_entry == entry)) rd_exempt_q[entry] <= 1'b0;
          if (wr_take && wr_entry == entry) wr_exempt_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign next_count = counted_q + ((update_clock || sr_clock) ? 0 : 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= 0;
      clock_q   <= 0;
    end else begin
      counted_q <= next_count;
      clock_q   <= clock_q + 1;
      if (rd_take) begin
        rd_start[rd_entry] <= next_count;
        rd_raw[rd_entry]   <= clock_q;
      end
      if (rmw_take) begin
        rd_start[rmw_entry] <= next_count;
        rd_raw[rmw_entry]   <= clock_q;
      end
      if (wr_take) begin
        wr_start[wr_entry] <= next_count;
        wr_raw[wr_entry]   <= clock_q;
      end
    end
  end

  initial wait_max = 0;

  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      rd_over[entry] = bound_holds && rd_valid[entry] && !rd_exempt_q[entry] && (|rd_pend[entry*COLS+:COLS]) &&
          counted_q - rd_start[entry] >= longint'(cfg_age_cap);
      wr_over[entry] = bound_holds && wr_valid[entry] && !wr_exempt_q[entry] && (|wr_pend[entry*COLS+:COLS]) &&
          counted_q - wr_start[entry] >= longint'(cfg_age_cap);
    end
  end

  // Worst wait and the first entries over the cap, for the log
  always @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (rd_valid[entry] && (|rd_pend[entry*COLS+:COLS]) && counted_q - rd_start[entry] > wait_max)
          wait_max = counted_q - rd_start[entry];
        if (wr_valid[entry] && (|wr_pend[entry*COLS+:COLS]) && counted_q - wr_start[entry] > wait_max)
          wait_max = counted_q - wr_start[entry];
        if (rd_over[entry] && counted_q - rd_start[entry] == longint'(cfg_age_cap))
          fail("age", $sformatf("%m read entry %0d waited %0d counted clocks of %0d since clock %0d", entry,
                                counted_q - rd_start[entry], clock_q - rd_raw[entry], rd_raw[entry]));
        if (wr_over[entry] && counted_q - wr_start[entry] == longint'(cfg_age_cap))
          fail("age", $sformatf("%m write entry %0d waited %0d counted clocks of %0d since clock %0d", entry,
                                counted_q - wr_start[entry], clock_q - wr_raw[entry], wr_raw[entry]));
      end
    end
  end

  final $display("MEASURE age %m wait_max %0d cap %0d", wait_max, cfg_age_cap);

  a_age_cap :
  assert property (@(posedge clk) disable iff (!rst_n) rd_over == '0 && wr_over == '0);

endmodule

bind rsd_hbmc rsd_age_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .TIMER_W(RSD_TIMER_W),
    .AGE_W(RSD_AGE_W)
) u_age_checker_pc0 (
    .clk(clk),
    .rst_n(rst_n_sync),
    .cfg_age_cap(cfg_age_cap),
    .cfg_t_xs(cfg_t_xs),
    .cfg_update_interval(cfg_update_interval),
    .cfg_t_rcd(cfg_t_rcd),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_rrdl(cfg_t_rrdl),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_ccdl(cfg_t_ccdl),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_rd2wr(cfg_t_rd2wr),
    .cfg_t_wr2rdl(cfg_t_wr2rdl),
    .cfg_t_wr2pre(cfg_t_wr2pre),
    .cfg_t_rfcpb(cfg_t_rfcpb),
    .cfg_t_rfcab(cfg_t_rfcab),
    .cfg_t_rrefd(cfg_t_rrefd),
    .cfg_t_refi(cfg_t_refi),
    .phy_update_req(phy_update_req),
    .phy_update_ack(phy_update_ack),
    .ctrl_update_req(ctrl_update_req),
    .phy_row_valid(phy_row_valid[0]),
    .phy_row_cmd(phy_row_cmd[0*3+:3]),
    .rd_take(g_pc[0].u_pc.u_rq.rd_take),
    .rd_entry(g_pc[0].u_pc.u_rq.rq_rd_entry),
    .rmw_take(g_pc[0].u_pc.u_rq.rmw_take),
    .rmw_entry(g_pc[0].u_pc.u_rq.rq_rmw_rentry),
    .wr_take(g_pc[0].u_pc.u_rq.wr_take),
    .wr_entry(g_pc[0].u_pc.u_rq.wr_entry),
    .rd_valid(g_pc[0].u_pc.u_rq.rd_valid),
    .rd_pend(g_pc[0].u_pc.u_rq.rd_pend),
    .wr_valid(g_pc[0].u_pc.u_rq.wr_valid),
    .wr_pend(g_pc[0].u_pc.u_rq.wr_pend)
);

bind rsd_hbmc rsd_age_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .TIMER_W(RSD_TIMER_W),
    .AGE_W(RSD_AGE_W)
) u_age_checker_pc1 (
    .clk(clk),
    .rst_n(rst_n_sync),
    .cfg_age_cap(cfg_age_cap),
    .cfg_t_xs(cfg_t_xs),
    .cfg_update_interval(cfg_update_interval),
    .cfg_t_rcd(cfg_t_rcd),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_rrdl(cfg_t_rrdl),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_ccdl(cfg_t_ccdl),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_rd2wr(cfg_t_rd2wr),
    .cfg_t_wr2rdl(cfg_t_wr2rdl),
    .cfg_t_wr2pre(cfg_t_wr2pre),
    .cfg_t_rfcpb(cfg_t_rfcpb),
    .cfg_t_rfcab(cfg_t_rfcab),
    .cfg_t_rrefd(cfg_t_rrefd),
    .cfg_t_refi(cfg_t_refi),
    .phy_update_req(phy_update_req),
    .phy_update_ack(phy_update_ack),
    .ctrl_update_req(ctrl_update_req),
    .phy_row_valid(phy_row_valid[1]),
    .phy_row_cmd(phy_row_cmd[1*3+:3]),
    .rd_take(g_pc[1].u_pc.u_rq.rd_take),
    .rd_entry(g_pc[1].u_pc.u_rq.rq_rd_entry),
    .rmw_take(g_pc[1].u_pc.u_rq.rmw_take),
    .rmw_entry(g_pc[1].u_pc.u_rq.rq_rmw_rentry),
    .wr_take(g_pc[1].u_pc.u_rq.wr_take),
    .wr_entry(g_pc[1].u_pc.u_rq.wr_entry),
    .rd_valid(g_pc[1].u_pc.u_rq.rd_valid),
    .rd_pend(g_pc[1].u_pc.u_rq.rd_pend),
    .wr_valid(g_pc[1].u_pc.u_rq.wr_valid),
    .wr_pend(g_pc[1].u_pc.u_rq.wr_pend)
);
