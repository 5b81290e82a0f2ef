// Worst-case service time and urgency threshold from the programmed timing set.
module rsd_csr_age #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    timing_write,
    cfg_t_rcd,
    cfg_t_rp,
    cfg_t_ras,
    cfg_t_rc,
    cfg_t_rrds,
    cfg_t_rrdl,
    cfg_t_faw,
    cfg_t_ccdl,
    cfg_t_rtp,
    cfg_t_rd2wr,
    cfg_t_wr2rds,
    cfg_t_wr2rdl,
    cfg_t_wr2pre,
    cfg_t_rfcpb,
    cfg_t_rfcab,
    cfg_t_rrefd,
    cfg_t_refi,
    cfg_age_cap,
    cfg_update_interval,
    age_urgent,
    age_no_bound
);

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"
  `include "rsd_regs.vh"

  localparam integer SPAN_W = RSD_TIMER_W + 4;  // holds the tick cost at the largest registers
  localparam integer SERVICE_W = 19;
  localparam integer INTERVAL_W = 24;
  localparam integer TICK_W = 5;
  localparam [SERVICE_W-1:0] SERVICE_NONE = {SERVICE_W{1'b1}};
  localparam [SERVICE_W-1:0] DEPTH = QUEUE_DEPTH[SERVICE_W-1:0];
  localparam [SPAN_W-1:0] WINDOW = RSD_MODE_WINDOW[SPAN_W-1:0];
  localparam integer WINDOW_EXTENDED_INT = RSD_MODE_WINDOW + RSD_EXTEND_SLACK;
  localparam [SPAN_W-1:0] WINDOW_EXTENDED = WINDOW_EXTENDED_INT[SPAN_W-1:0];
  localparam [SPAN_W-1:0] REACH = RSD_WINDOW_REACH[SPAN_W-1:0];
  localparam [SPAN_W-1:0] PRECHARGE_MIN = RSD_PRECHARGE_MIN_SL[SPAN_W-1:0];
  localparam [SPAN_W-1:0] COLUMN_GAP_MIN = 2;  // slots, one clock
  localparam [SPAN_W-1:0] REQUEST_GAP = RSD_REFRESH_REQUEST_GAP[SPAN_W-1:0];
  localparam integer REQUEST_GAP_SLOTS_INT = 2 * RSD_REFRESH_REQUEST_GAP;
  localparam [SPAN_W-1:0] REQUEST_GAP_SLOTS = REQUEST_GAP_SLOTS_INT[SPAN_W-1:0];
  localparam integer PICK_LAG_SLOTS_INT = 2 * RSD_REFRESH_PICK_LAG;
  localparam [SPAN_W-1:0] PICK_LAG_SLOTS = PICK_LAG_SLOTS_INT[SPAN_W-1:0];
  localparam [SPAN_W-1:0] BURST_BANKS = RSD_FALLBACK_BANKS[SPAN_W-1:0];
  // An unforced REFpb of another bank can still come three clocks after the bank of the oldest
  // urgent entry closes, because the scheduler sees the urgent ACT three clocks late.
  localparam [SPAN_W-1:0] REFRESH_LAG = 6;  // slots
  // Two controller-update quiesces and the clock of the SRE
  localparam integer FIXED_INT = 2 * RSD_UPDATE_ACK_MAX + 1;
  localparam [SPAN_W-1:0] FIXED_CLOCKS = FIXED_INT[SPAN_W-1:0];
  localparam integer TICK_LAST_INT = RSD_SERVICE_TICKS_MAX - 1;
  localparam [TICK_W-1:0] TICK_LAST = TICK_LAST_INT[TICK_W-1:0];

  // The search waits for a written timing to pass the six stages below.
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_CLOCKS = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire timing_write;  // any timing register written this clock

  // TIMING REGISTERS IN SLOTS
  input wire [RSD_TIMER_W-1:0] cfg_t_rcd;
  input wire [RSD_TIMER_W-1:0] cfg_t_rp;
  input wire [RSD_TIMER_W-1:0] cfg_t_ras;
  input wire [RSD_TIMER_W-1:0] cfg_t_rc;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrds;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_faw;
  input wire [RSD_TIMER_W-1:0] cfg_t_ccdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_rtp;
  input wire [RSD_TIMER_W-1:0] cfg_t_rd2wr;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2rds;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2rdl;
  input wire [RSD_TIMER_W-1:0] cfg_t_wr2pre;
  input wire [RSD_TIMER_W-1:0] cfg_t_rfcpb;
  input wire [RSD_TIMER_W-1:0] cfg_t_rfcab;
  input wire [RSD_TIMER_W-1:0] cfg_t_rrefd;
  input wire [RSD_REFI_W-1:0] cfg_t_refi;

  // LIMITS
  input wire [RSD_AGE_W-1:0] cfg_age_cap;
  input wire [INTERVAL_W-1:0] cfg_update_interval;

  // RESULTS
  output wire [RSD_AGE_W-1:0] age_urgent;
  output wire age_no_bound;

  // Slots to clocks, rounded up
  function automatic [SPAN_W-1:0] clocks;
    input [SPAN_W-1:0] slots;
    begin
      clocks = (slots + 1'b1) >> 1;
    end
  endfunction

  function automatic [SPAN_W-1:0] larger;
    input [SPAN_W-1:0] first;
    input [SPAN_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  function automatic [SPAN_W-1:0] widen;
    input [RSD_TIMER_W-1:0] value;
    begin
      widen = {{(SPAN_W - RSD_TIMER_W) {1'b0}}, value};
    end
  endfunction

  // STAGE 1: COLUMN SPAN AND SLOT MAXIMA
  reg [SPAN_W-1:0] read_span_s1;  // ACT to the last RD of a chunk plus tRTP
  reg [SPAN_W-1:0] write_span_s1;  // ACT to the last WR of a chunk plus WR to PRE
  reg [SPAN_W-1:0] col_span_s1;  // ACT to the last column of a chunk
  reg [SPAN_W-1:0] ras_s1;
  reg [SPAN_W-1:0] close_wait_s1;  // longest wait of a PRE after the last command of its row
  reg [SPAN_W-1:0] precharge_s1;
  reg [SPAN_W-1:0] act_wait_s1;  // bank closed to its ACT
  reg [SPAN_W-1:0] wr2rd_s1;  // WR to RD of either group
  reg [SPAN_W-1:0] rd2wr_s1;
  reg [SPAN_W-1:0] row_cycle_s1;
  reg [SPAN_W-1:0] rrd_s1;  // ACT to ACT of either group
  reg [SPAN_W-1:0] faw_s1;
  reg [SPAN_W-1:0] rfcpb_s1;
  reg [SPAN_W-1:0] rfcab_s1;
  reg [SPAN_W-1:0] rrefd_s1;
  reg [RSD_REFI_W-1:0] tick_clocks_s1;
  // Columns of one bank never share a clock, so a tCCDL below two slots spaces them as two.
  wire [SPAN_W-1:0] col_gap = larger(widen(cfg_t_ccdl), COLUMN_GAP_MIN);
  wire [SPAN_W-1:0] col_span = widen(cfg_t_rcd) + (col_gap << 1) + col_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_span_s1 <= {SPAN_W{1'b0}};
      write_span_s1 <= {SPAN_W{1'b0}};
      col_span_s1 <= {SPAN_W{1'b0}};
      ras_s1 <= {SPAN_W{1'b0}};
      close_wait_s1 <= {SPAN_W{1'b0}};
      precharge_s1 <= {SPAN_W{1'b0}};
      act_wait_s1 <= {SPAN_W{1'b0}};
      wr2rd_s1 <= {SPAN_W{1'b0}};
      rd2wr_s1 <= {SPAN_W{1'b0}};
      row_cycle_s1 <= {SPAN_W{1'b0}};
      rrd_s1 <= {SPAN_W{1'b0}};
      faw_s1 <= {SPAN_W{1'b0}};
      rfcpb_s1 <= {SPAN_W{1'b0}};
      rfcab_s1 <= {SPAN_W{1'b0}};
      rrefd_s1 <= {SPAN_W{1'b0}};
      tick_clocks_s1 <= {RSD_REFI_W{1'b0}};
    end else begin
      read_span_s1 <= col_span + widen(cfg_t_rtp);
      write_span_s1 <= col_span + widen(cfg_t_wr2pre);
      col_span_s1 <= col_span;
      ras_s1 <= widen(cfg_t_ras);
      close_wait_s1 <= larger(widen(cfg_t_ras), larger(widen(cfg_t_rtp), widen(cfg_t_wr2pre)));
      precharge_s1 <= larger(widen(cfg_t_rp), PRECHARGE_MIN);
      act_wait_s1 <= larger(
          larger(widen(cfg_t_rp), PRECHARGE_MIN), widen(cfg_t_rrefd) + REFRESH_LAG
      );
      wr2rd_s1 <= larger(widen(cfg_t_wr2rdl), widen(cfg_t_wr2rds));
      rd2wr_s1 <= widen(cfg_t_rd2wr);
      row_cycle_s1 <= widen(cfg_t_rc);
      rrd_s1 <= larger(widen(cfg_t_rrdl), widen(cfg_t_rrds));
      faw_s1 <= widen(cfg_t_faw);
      rfcpb_s1 <= widen(cfg_t_rfcpb);
      rfcab_s1 <= widen(cfg_t_rfcab);
      rrefd_s1 <= widen(cfg_t_rrefd);
      tick_clocks_s1 <= cfg_t_refi >> 3;
    end
  end

  // STAGE 2: ROW PHASES IN CLOCKS
  // A row stays open for the later of tRAS and its last column plus tRTP or WR to PRE.
  reg [SPAN_W-1:0] read_open_s2;
  reg [SPAN_W-1:0] write_open_s2;
  reg [SPAN_W-1:0] close_wait_s2;
  reg [SPAN_W-1:0] col_reach_s2;
  reg [SPAN_W-1:0] precharge_s2;
  reg [SPAN_W-1:0] act_wait_s2;
  reg [SPAN_W-1:0] turn_s2;
  reg [SPAN_W-1:0] row_cycle_s2;
  reg [SPAN_W-1:0] act_gap_s2;
  reg [SPAN_W-1:0] rfcpb_s2;
  reg [SPAN_W-1:0] rfcab_s2;
  reg [SPAN_W-1:0] rrefd_s2;
  reg [SPAN_W-1:0] burst_step_s2;  // PRE and REFpb of one bank in a forced burst
  reg [RSD_REFI_W-1:0] tick_clocks_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_s2 <= {SPAN_W{1'b0}};
      write_open_s2 <= {SPAN_W{1'b0}};
      close_wait_s2 <= {SPAN_W{1'b0}};
      col_reach_s2 <= {SPAN_W{1'b0}};
      precharge_s2 <= {SPAN_W{1'b0}};
      act_wait_s2 <= {SPAN_W{1'b0}};
      turn_s2 <= {SPAN_W{1'b0}};
      row_cycle_s2 <= {SPAN_W{1'b0}};
      act_gap_s2 <= {SPAN_W{1'b0}};
      rfcpb_s2 <= {SPAN_W{1'b0}};
      rfcab_s2 <= {SPAN_W{1'b0}};
      rrefd_s2 <= {SPAN_W{1'b0}};
      burst_step_s2 <= {SPAN_W{1'b0}};
      tick_clocks_s2 <= {RSD_REFI_W{1'b0}};
    end else begin
      read_open_s2 <= clocks(larger(ras_s1, read_span_s1));
      write_open_s2 <= clocks(larger(ras_s1, write_span_s1));
      close_wait_s2 <= clocks(close_wait_s1);
      col_reach_s2 <= clocks(col_span_s1);
      precharge_s2 <= clocks(precharge_s1);
      act_wait_s2 <= clocks(act_wait_s1);
      turn_s2 <= clocks(larger(wr2rd_s1, rd2wr_s1));
      row_cycle_s2 <= clocks(row_cycle_s1);
      act_gap_s2 <= clocks(larger(rrd_s1, faw_s1));
      rfcpb_s2 <= clocks(rfcpb_s1);
      rfcab_s2 <= clocks(rfcab_s1);
      rrefd_s2 <= clocks(rrefd_s1);
      burst_step_s2 <= clocks(larger(rrefd_s1 + PICK_LAG_SLOTS, REQUEST_GAP_SLOTS)) + REQUEST_GAP;
      tick_clocks_s2 <= tick_clocks_s1;
    end
  end

  // STAGE 3: ROW CYCLES
  reg [SPAN_W-1:0] read_cycle_s3;
  reg [SPAN_W-1:0] write_cycle_s3;
  reg [SPAN_W-1:0] bank_free_s3;  // close an open row and meet tRC for a refresh
  reg [SPAN_W-1:0] chunk_reach_s3;  // first chunk of a window
  reg [SPAN_W-1:0] turn_s3;
  reg [SPAN_W-1:0] refresh_s3;  // forced burst ending with the bank's REFpb, or the fallback REFab
  reg [SPAN_W-1:0] window_long_s3;  // a window with its extension
  reg [SPAN_W-1:0] rfcab_s3;
  reg [RSD_REFI_W-1:0] tick_clocks_s3;
  wire [SPAN_W-1:0] row_floor = larger(row_cycle_s2, act_gap_s2);
  wire [SPAN_W-1:0] open_longest = larger(read_open_s2, write_open_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cycle_s3 <= {SPAN_W{1'b0}};
      write_cycle_s3 <= {SPAN_W{1'b0}};
      bank_free_s3 <= {SPAN_W{1'b0}};
      chunk_reach_s3 <= {SPAN_W{1'b0}};
      turn_s3 <= {SPAN_W{1'b0}};
      refresh_s3 <= {SPAN_W{1'b0}};
      window_long_s3 <= {SPAN_W{1'b0}};
      rfcab_s3 <= {SPAN_W{1'b0}};
      tick_clocks_s3 <= {RSD_REFI_W{1'b0}};
    end else begin
      read_cycle_s3 <= larger(row_floor, read_open_s2 + act_wait_s2);
      write_cycle_s3 <= larger(row_floor, write_open_s2 + act_wait_s2);
      bank_free_s3 <= larger(row_cycle_s2, open_longest + precharge_s2);
      chunk_reach_s3 <= larger(row_cycle_s2, close_wait_s2 + act_wait_s2) + col_reach_s2;
      turn_s3 <= turn_s2;
      refresh_s3 <= larger(burst_step_s2 * BURST_BANKS + rrefd_s2 + rfcpb_s2, rfcab_s2);
      window_long_s3 <= col_reach_s2 + WINDOW_EXTENDED;
      rfcab_s3 <= rfcab_s2;
      tick_clocks_s3 <= tick_clocks_s2;
    end
  end

  // STAGE 4: SERVICE TERMS
  reg [SPAN_W-1:0] pair_s4;  // one chunk of each direction with their turnarounds
  reg [SPAN_W-1:0] window_pair_s4;  // one window of each direction, one of them extended
  reg [SPAN_W-1:0] tick_cost_s4;  // forced refresh of the bank or the fallback, per tick
  reg [SPAN_W-1:0] once_s4;  // self-refresh entry and quiesces
  reg window_fits_s4;
  reg [RSD_REFI_W-1:0] tick_clocks_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_s4 <= {SPAN_W{1'b0}};
      window_pair_s4 <= {SPAN_W{1'b0}};
      tick_cost_s4 <= {SPAN_W{1'b0}};
      once_s4 <= {SPAN_W{1'b0}};
      window_fits_s4 <= 1'b0;
      tick_clocks_s4 <= {RSD_REFI_W{1'b0}};
    end else begin
      pair_s4 <= read_cycle_s3 + write_cycle_s3 + (turn_s3 << 1);
      window_pair_s4 <= window_long_s3 + WINDOW;
      tick_cost_s4 <= bank_free_s3 + refresh_s3 + window_long_s3;
      once_s4 <= rfcab_s3 + FIXED_CLOCKS;
      window_fits_s4 <= chunk_reach_s3 <= REACH;
      tick_clocks_s4 <= tick_clocks_s3;
    end
  end

  // STAGE 5: ROW TERM
  // Every chunk of the entry's direction costs one row cycle pair, or one window of each
  // direction when both directions hold urgent entries, the other direction's extended.
  reg [SERVICE_W-1:0] rows_s5;
  reg [SERVICE_W-1:0] once_s5;
  reg [SERVICE_W-1:0] tick_cost_s5;
  reg window_fits_s5;
  reg [SERVICE_W-1:0] tick_clocks_s5;
  wire [SPAN_W-1:0] chunk_cost = larger(pair_s4, window_pair_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_s5 <= {SERVICE_W{1'b0}};
      once_s5 <= {SERVICE_W{1'b0}};
      tick_cost_s5 <= {SERVICE_W{1'b0}};
      window_fits_s5 <= 1'b0;
      tick_clocks_s5 <= {SERVICE_W{1'b0}};
    end else begin
      rows_s5 <= {{(SERVICE_W - SPAN_W) {1'b0}}, chunk_cost} * DEPTH;
      once_s5 <= {{(SERVICE_W - SPAN_W) {1'b0}}, once_s4};
      tick_cost_s5 <= {{(SERVICE_W - SPAN_W) {1'b0}}, tick_cost_s4};
      window_fits_s5 <= window_fits_s4;
      tick_clocks_s5 <= {{(SERVICE_W - RSD_REFI_W) {1'b0}}, tick_clocks_s4};
    end
  end

  // STAGE 6: BASE TIME
  reg [SERVICE_W-1:0] base_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_s6 <= {SERVICE_W{1'b0}};
    end else begin
      base_s6 <= rows_s5 + once_s5;
    end
  end

  // TICK SEARCH
  // S is the base time plus one forced refresh per tick in the window, and a window of S clocks
  // holds at most floor(S / I) + 1 ticks of the 4x interval I. The search tries one tick count a
  // clock, from one up, and keeps the first with S below the count times I.
  localparam integer SEARCH_W = 2;
  localparam [SEARCH_W-1:0] SEARCH_WAIT = 2'd0;
  localparam [SEARCH_W-1:0] SEARCH_RUN = 2'd1;
  localparam [SEARCH_W-1:0] SEARCH_DONE = 2'd2;

  reg [SETTLE_W-1:0] settle_q;
  reg [SEARCH_W-1:0] search_q;
  reg [TICK_W-1:0] ticks_q;
  reg [SERVICE_W-1:0] trial_q;
  reg [SERVICE_W-1:0] limit_q;
  reg [SERVICE_W-1:0] service_q;  // all ones while unknown or unbounded
  reg found_q;
  wire trial_fits = trial_q < limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q  <= SETTLE_CLOCKS;
      search_q  <= SEARCH_WAIT;
      ticks_q   <= {TICK_W{1'b0}};
      trial_q   <= {SERVICE_W{1'b0}};
      limit_q   <= {SERVICE_W{1'b0}};
      service_q <= SERVICE_NONE;
      found_q   <= 1'b0;
    end else if (timing_write) begin
      settle_q  <= SETTLE_CLOCKS;
      search_q  <= SEARCH_WAIT;
      service_q <= SERVICE_NONE;
      found_q   <= 1'b0;
    end else begin
      case (search_q)
        SEARCH_WAIT: begin
          if (settle_q != {SETTLE_W{1'b0}}) begin
            settle_q <= settle_q - 1'b1;
          end else begin
            search_q <= SEARCH_RUN;
            ticks_q  <= {TICK_W{1'b0}};
            trial_q  <= base_s6 + tick_cost_s5;
            limit_q  <= tick_clocks_s5;
          end
        end
        SEARCH_RUN: begin
          if (trial_fits) begin
            search_q  <= SEARCH_DONE;
            service_q <= trial_q;
            found_q   <= 1'b1;
          end else if (ticks_q == TICK_LAST) begin
            search_q <= SEARCH_DONE;
          end else begin
            ticks_q <= ticks_q + 1'b1;
            trial_q <= trial_q + tick_cost_s5;
            limit_q <= limit_q + tick_clocks_s5;
          end
        end
        default: search_q <= SEARCH_DONE;
      endcase
    end
  end

  // THRESHOLD AND BOUND
  // Until the search ends the threshold is zero, which makes every entry urgent. Where the cap
  // gives no bound, half the cap keeps the oldest entries first without making every entry urgent,
  // which would hold refresh and the controller updates behind urgent ACTs all the time.
  localparam [SERVICE_W-1:0] AGE_LIMIT = {{(SERVICE_W - RSD_AGE_W) {1'b0}}, {RSD_AGE_W{1'b1}}};
  wire [SERVICE_W-1:0] cap_wide = {{(SERVICE_W - RSD_AGE_W) {1'b0}}, cfg_age_cap};
  wire [SERVICE_W-1:0] interval_wide = cfg_update_interval[SERVICE_W-1:0];
  wire interval_high = |cfg_update_interval[INTERVAL_W-1:SERVICE_W];
  wire cap_covers = found_q && service_q <= AGE_LIMIT && cap_wide >= service_q;
  wire interval_ok = cfg_update_interval == {INTERVAL_W{1'b0}} || interval_high ||
      interval_wide >= service_q;
  wire settled = search_q == SEARCH_DONE;
  reg [RSD_AGE_W-1:0] urgent_q;
  reg no_bound_q;
  wire [RSD_AGE_W-1:0] urgent_age = cfg_age_cap - service_q[RSD_AGE_W-1:0];
  wire [RSD_AGE_W-1:0] cap_half = {1'b0, cfg_age_cap[RSD_AGE_W-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q   <= {RSD_AGE_W{1'b0}};
      no_bound_q <= 1'b0;
    end else begin
      urgent_q   <= cap_covers ? urgent_age : settled ? cap_half : {RSD_AGE_W{1'b0}};
      no_bound_q <= settled && !(cap_covers && interval_ok && window_fits_s5);
    end
  end

  assign age_urgent   = urgent_q;
  assign age_no_bound = no_bound_q;

endmodule
