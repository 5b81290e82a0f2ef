module rsd_bank_checker #(
    parameter integer NUM_BANKS = 48,
    parameter integer ROW_W = 15,
    parameter integer TIMER_W = 9,
    parameter integer CMD_W = 3,
    parameter integer BANK_W = 6,
    parameter integer SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] cfg_t_rcd,
    input logic [TIMER_W-1:0] cfg_t_rp,
    input logic [TIMER_W-1:0] cfg_t_ras,
    input logic [TIMER_W-1:0] cfg_t_rc,
    input logic [TIMER_W-1:0] cfg_t_rrds,
    input logic [TIMER_W-1:0] cfg_t_rrdl,
    input logic [TIMER_W-1:0] cfg_t_faw,
    input logic [TIMER_W-1:0] cfg_t_ccdl,
    input logic [TIMER_W-1:0] cfg_t_rtp,
    input logic [TIMER_W-1:0] cfg_t_rd2wr,
    input logic [TIMER_W-1:0] cfg_t_wr2rds,
    input logic [TIMER_W-1:0] cfg_t_wr2rdl,
    input logic [TIMER_W-1:0] cfg_t_wr2pre,
    input logic [TIMER_W-1:0] cfg_t_rfcpb,
    input logic [TIMER_W-1:0] cfg_t_rfcab,
    input logic [TIMER_W-1:0] cfg_t_rrefd,
    input logic [TIMER_W-1:0] cfg_t_xs,
    input logic [TIMER_W-1:0] cfg_t_ckesr,
    input logic [TIMER_W-1:0] cfg_t_mrd,
    input logic sc_row_valid,
    input logic [CMD_W-1:0] sc_row_cmd,
    input logic [BANK_W-1:0] sc_row_bank,
    input logic [ROW_W-1:0] sc_row_row,
    input logic [SLOTS-1:0] sc_col_valid,
    input logic [SLOTS-1:0] sc_col_write,
    input logic [SLOTS-1:0] sc_col_ap,
    input logic [SLOTS*BANK_W-1:0] sc_col_bank,
    input logic [NUM_BANKS-1:0] bk_open,
    input logic [NUM_BANKS*ROW_W-1:0] bk_row,
    input logic [NUM_BANKS-1:0] bk_act_ok,
    input logic [NUM_BANKS-1:0] bk_pre_ok,
    input logic [NUM_BANKS-1:0] bk_refpb_ok,
    input logic [SLOTS*NUM_BANKS-1:0] bk_rd_ok,
    input logic [SLOTS*NUM_BANKS-1:0] bk_wr_ok,
    input logic bk_prea_ok,
    input logic bk_refab_ok,
    input logic bk_mrs_ok,
    input logic bk_sre_ok,
    input logic bk_srx_ok,
    input logic bk_in_sr
);

  `include "rsd_defs.vh"

  localparam integer BG_COUNT = 4;
  localparam integer TIME_W = 32;
  localparam logic [TIME_W-1:0] START = 32'd4096;  // every limit met at reset
  localparam logic [TIME_W-1:0] TCCDS = 32'd1;
  // A bank reopens no sooner than six slots after it closed, whatever tRP holds.
  localparam logic [TIME_W-1:0] REOPEN = 32'd6;

  typedef logic [TIME_W-1:0] stamp_t;

  function automatic stamp_t after(stamp_t when, logic [TIMER_W-1:0] t_slots);
    return when + stamp_t'(t_slots);
  endfunction

  function automatic stamp_t later(stamp_t a, stamp_t b);
    return (a > b) ? a : b;
  endfunction

  // COMMAND DECODE
  logic row_act, row_pre, row_prea, row_refpb, row_refab, row_mrs, row_sre, row_srx;
  assign row_act   = sc_row_valid && sc_row_cmd == RSD_CMD_ACT;
  assign row_pre   = sc_row_valid && sc_row_cmd == RSD_CMD_PRE;
  assign row_prea  = sc_row_valid && sc_row_cmd == RSD_CMD_PREA;
  assign row_refpb = sc_row_valid && sc_row_cmd == RSD_CMD_REFPB;
  assign row_refab = sc_row_valid && sc_row_cmd == RSD_CMD_REFAB;
  assign row_mrs   = sc_row_valid && sc_row_cmd == RSD_CMD_MRS;
  assign row_sre   = sc_row_valid && sc_row_cmd == RSD_CMD_SRE;
  assign row_srx   = sc_row_valid && sc_row_cmd == RSD_CMD_SRX;

  function automatic int col_bank(int s);
    return int'(sc_col_bank[s*RSD_BANK_W+:RSD_BANK_W]);
  endfunction

  function automatic int bg_of(int b);
    return (b >> 2) & 3;
  endfunction

  // SHADOW
  // Slot times of the last commands. now is slot 0 of the clock whose
  // commands are on the port.
  stamp_t now;
  logic shadow_open[NUM_BANKS];
  logic [ROW_W-1:0] shadow_row[NUM_BANKS];
  stamp_t last_act[NUM_BANKS];
  stamp_t last_pre[NUM_BANKS];
  stamp_t autopre[NUM_BANKS];
  stamp_t last_close[NUM_BANKS];
  stamp_t last_rd[NUM_BANKS];
  stamp_t last_wr[NUM_BANKS];
  stamp_t last_refpb[NUM_BANKS];
  stamp_t bg_col[BG_COUNT];
  stamp_t bg_wr[BG_COUNT];
  stamp_t bg_act[BG_COUNT];
  stamp_t any_col, any_rd, any_wr, any_act, any_refpb, last_refab, last_mrs, last_srx, last_sre;
  stamp_t act_hist[4];
  logic [BANK_W-1:0] last_refpb_bank;
  logic in_sr;
  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= START;
      past_valid <= 1'b0;
      in_sr <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        shadow_open[b] <= 1'b0;
        shadow_row[b] <= '0;
        last_act[b] <= '0;
        last_pre[b] <= '0;
        autopre[b] <= '0;
        last_close[b] <= '0;
        last_rd[b] <= '0;
        last_wr[b] <= '0;
        last_refpb[b] <= '0;
      end
      for (int g = 0; g < BG_COUNT; g++) begin
        bg_col[g] <= '0;
        bg_wr[g]  <= '0;
        bg_act[g] <= '0;
      end
      for (int i = 0; i < 4; i++) act_hist[i] <= '0;
      any_col <= '0;
      any_rd <= '0;
      any_wr <= '0;
      any_act <= '0;
      any_refpb <= '0;
      last_refab <= '0;
      last_mrs <= '0;
      last_srx <= '0;
      last_sre <= '0;
      last_refpb_bank <= '0;
    end else begin
      now <= now + 32'd2;
      past_valid <= 1'b1;
      if (row_act) begin
        shadow_open[sc_row_bank] <= 1'b1;
        shadow_row[sc_row_bank] <= sc_row_row;
        last_act[sc_row_bank] <= now;
        any_act <= now;
        bg_act[bg_of(int'(sc_row_bank))] <= now;
        act_hist[0] <= now;
        for (int i = 1; i < 4; i++) act_hist[i] <= act_hist[i-1];
      end
      if (row_pre) begin
        shadow_open[sc_row_bank] <= 1'b0;
        last_pre[sc_row_bank] <= now;
        last_close[sc_row_bank] <= now;
      end
      if (row_prea) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (shadow_open[b]) begin
            shadow_open[b] <= 1'b0;
            last_pre[b] <= now;
            last_close[b] <= now;
          end
        end
      end
      if (row_refpb) begin
        last_refpb[sc_row_bank] <= now;
        any_refpb <= now;
        last_refpb_bank <= sc_row_bank;
      end
      if (row_refab) last_refab <= now;
      if (row_mrs) last_mrs <= now;
      if (row_sre) begin
        last_sre <= now;
        in_sr <= 1'b1;
      end
      if (row_srx) begin
        last_srx <= now;
        in_sr <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (sc_col_valid[s]) begin
          any_col <= now + s;
          bg_col[bg_of(col_bank(s))] <= now + s;
          if (sc_col_write[s]) begin
            any_wr <= now + s;
            bg_wr[bg_of(col_bank(s))] <= now + s;
            last_wr[col_bank(s)] <= now + s;
          end else begin
            any_rd <= now + s;
            last_rd[col_bank(s)] <= now + s;
          end
          if (sc_col_ap[s]) begin
            shadow_open[col_bank(s)] <= 1'b0;
            last_close[col_bank(s)] <= now + s;
            autopre[col_bank(
                s
            )] <= later(
                later(
                    after(
                        last_act[col_bank(s)], cfg_t_ras
                    ),
                    after(
                        now + s, sc_col_write[s] ? cfg_t_wr2pre : cfg_t_rtp)
                ),
                later(
                    after(
                        last_rd[col_bank(s)], cfg_t_rtp
                    ),
                    after(
                        last_wr[col_bank(s)], cfg_t_wr2pre))
            );
          end
        end
      end
    end
  end

  // FLAGS OF THE LAST CLOCK
  logic [NUM_BANKS-1:0] act_ok_q, pre_ok_q, refpb_ok_q, open_q;
  logic [NUM_BANKS*ROW_W-1:0] row_q;
  logic [SLOTS*NUM_BANKS-1:0] rd_ok_q, wr_ok_q;
  logic prea_ok_q, refab_ok_q, mrs_ok_q, sre_ok_q, srx_ok_q, in_sr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_q <= '0;
      pre_ok_q <= '0;
      refpb_ok_q <= '0;
      open_q <= '0;
      row_q <= '0;
      rd_ok_q <= '0;
      wr_ok_q <= '0;
      prea_ok_q <= 1'b0;
      refab_ok_q <= 1'b0;
      mrs_ok_q <= 1'b0;
      sre_ok_q <= 1'b0;
      srx_ok_q <= 1'b0;
      in_sr_q <= 1'b0;
    end else begin
      act_ok_q <= bk_act_ok;
      pre_ok_q <= bk_pre_ok;
      refpb_ok_q <= bk_refpb_ok;
      open_q <= bk_open;
      row_q <= bk_row;
      rd_ok_q <= bk_rd_ok;
      wr_ok_q <= bk_wr_ok;
      prea_ok_q <= bk_prea_ok;
      refab_ok_q <= bk_refab_ok;
      mrs_ok_q <= bk_mrs_ok;
      sre_ok_q <= bk_sre_ok;
      srx_ok_q <= bk_srx_ok;
      in_sr_q <= bk_in_sr;
    end
  end

  // LEGALITY IN THIS CLOCK FROM THE SHADOW
  stamp_t chan_free;
  logic chan_ok[SLOTS];
  logic act_legal[NUM_BANKS];
  logic pre_legal[NUM_BANKS];
  logic refpb_legal[NUM_BANKS];
  logic idle[NUM_BANKS];
  logic refpb_apart[NUM_BANKS];
  logic prea_bank_legal[NUM_BANKS];
  logic rd_legal[SLOTS][NUM_BANKS];
  logic wr_legal[SLOTS][NUM_BANKS];
  logic prea_legal, all_idle, srx_legal;

  assign chan_free = later(
      later(after(last_refab, cfg_t_rfcab), after(last_mrs, cfg_t_mrd)), after(last_srx, cfg_t_xs)
  );
  assign srx_legal = in_sr && now >= after(last_sre, cfg_t_ckesr);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) chan_ok[s] = !in_sr && now + s >= chan_free;
    for (int b = 0; b < NUM_BANKS; b++) begin
      stamp_t precharged;
      stamp_t col_ready;
      // Each limit on its own: tRC from the ACT, tRP from a PRE or from the
      // start of an auto-precharge, and tRFCpb from a REFpb.
      precharged = later(
        later(
          after(last_act[b], cfg_t_rc), after(last_pre[b], cfg_t_rp)
        ),
        later(
          after(autopre[b], cfg_t_rp), after(last_refpb[b], cfg_t_rfcpb))
      );
      idle[b] = !shadow_open[b] && now >= precharged;
      refpb_apart[b] = int'(last_refpb_bank) == b || now >= after(any_refpb, cfg_t_rrefd);
      act_legal[b] = chan_ok[0] && idle[b] && refpb_apart[b] && now >= last_close[b] + REOPEN &&
          now >= after(any_act, cfg_t_rrds) &&
          now >= after(bg_act[bg_of(b)], cfg_t_rrdl) && now >= after(act_hist[3], cfg_t_faw);
      refpb_legal[b] = chan_ok[0] && idle[b] && refpb_apart[b];
      pre_legal[b] = chan_ok[0] && shadow_open[b] && now >= after(last_act[b], cfg_t_ras) &&
          now >= after(last_rd[b], cfg_t_rtp) && now >= after(last_wr[b], cfg_t_wr2pre);
      prea_bank_legal[b] = shadow_open[b] ?
          pre_legal[b] : (now >= autopre[b] && now >= after(last_refpb[b], cfg_t_rfcpb));
      for (int s = 0; s < SLOTS; s++) begin
        col_ready = later(later(after(last_act[b], cfg_t_rcd), after(bg_col[bg_of(b)], cfg_t_ccdl)),
                          any_col + TCCDS);
        rd_legal[s][b] = chan_ok[s] && shadow_open[b] && now + s >= later(
            col_ready, later(after(bg_wr[bg_of(b)], cfg_t_wr2rdl), after(any_wr, cfg_t_wr2rds)));
        wr_legal[s][b] = chan_ok[s] && shadow_open[b] &&
            now + s >= later(col_ready, after(any_rd, cfg_t_rd2wr));
      end
    end
    prea_legal = chan_ok[0];
    all_idle   = chan_ok[0];
    for (int b = 0; b < NUM_BANKS; b++) begin
      prea_legal = prea_legal && prea_bank_legal[b];
      all_idle   = all_idle && idle[b];
    end
  end

  // FLAGS ARE NEVER OPTIMISTIC
  // A flag of the last clock promises legality in this one.
  genvar gb, gs;
  generate
    for (gb = 0; gb < NUM_BANKS; gb++) begin : g_bank
      a_act_flag :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && act_ok_q[gb] |->
                       act_legal[gb]);
      a_pre_flag :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && pre_ok_q[gb] |->
                       pre_legal[gb]);
      a_refpb_flag :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && refpb_ok_q[gb] |-> refpb_legal[gb]);
      a_open_state :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid |->
                       open_q[gb] == shadow_open[gb]);
      a_row_state :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && shadow_open[gb] |->
                       row_q[gb*ROW_W+:ROW_W] == shadow_row[gb]);
      for (gs = 0; gs < SLOTS; gs++) begin : g_slot
        a_rd_flag :
        assert property (@(posedge clk) disable iff (!rst_n) past_valid && rd_ok_q[gs*NUM_BANKS+gb] |-> rd_legal[gs][gb]);
        a_wr_flag :
        assert property (@(posedge clk) disable iff (!rst_n) past_valid && wr_ok_q[gs*NUM_BANKS+gb] |-> wr_legal[gs][gb]);
      end
    end
  endgenerate

  a_prea_flag :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && prea_ok_q |-> prea_legal);
  a_refab_flag :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && refab_ok_q |-> all_idle);
  a_mrs_flag :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && mrs_ok_q |-> all_idle);
  a_sre_flag :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && sre_ok_q |-> all_idle);
  a_srx_flag :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && srx_ok_q |-> srx_legal);
  a_sr_state :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> in_sr_q == in_sr);

  // COMMANDS ONLY ON SET FLAGS
  logic [BANK_W-1:0] row_bank_q;
  assign row_bank_q = sc_row_bank;

  a_act_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_act |->
                   past_valid && act_ok_q[row_bank_q] && act_legal[row_bank_q]);
  a_pre_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_pre |->
                   past_valid && pre_ok_q[row_bank_q] && pre_legal[row_bank_q]);
  a_refpb_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_refpb |->
                   past_valid && refpb_ok_q[row_bank_q] && refpb_legal[row_bank_q]);
  a_prea_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_prea |->
                   past_valid && prea_ok_q && prea_legal);
  a_refab_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_refab |->
                   past_valid && refab_ok_q && all_idle);
  a_mrs_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_mrs |->
                   past_valid && mrs_ok_q && all_idle);
  a_sre_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_sre |->
                   past_valid && sre_ok_q && all_idle);
  a_srx_on_flag :
  assert property (@(posedge clk) disable iff (!rst_n) row_srx |->
                   past_valid && srx_ok_q && srx_legal);

  generate
    for (gs = 0; gs < SLOTS; gs++) begin : g_col
      logic [BANK_W-1:0] bank;
      assign bank = sc_col_bank[gs*RSD_BANK_W+:RSD_BANK_W];
      a_rd_on_flag :
      assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[gs] && !sc_col_write[gs]
                       |-> past_valid && rd_ok_q[gs*NUM_BANKS+bank] &&
                       rd_legal[gs][bank]);
      a_wr_on_flag :
      assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[gs] && sc_col_write[gs]
                       |-> past_valid && wr_ok_q[gs*NUM_BANKS+bank] &&
                       wr_legal[gs][bank]);

      // INVARIANTS
      a_col_bank_range :
      assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[gs] |->
                       int'(bank) < NUM_BANKS);
      a_col_open :
      assert property (@(posedge clk) disable iff (!rst_n) sc_col_valid[gs] |-> shadow_open[bank]);
    end
  endgenerate

  a_row_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_act || row_pre || row_refpb |-> int'(row_bank_q) < NUM_BANKS);
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) row_act |-> !shadow_open[row_bank_q]);
  a_nothing_in_sr :
  assert property (@(posedge clk) disable iff (!rst_n) in_sr |->
                   !sc_col_valid && (!sc_row_valid || row_srx));

endmodule

bind rsd_bank rsd_bank_checker #(
    .NUM_BANKS(NUM_BANKS),
    .ROW_W(ROW_W),
    .TIMER_W(RSD_TIMER_W),
    .CMD_W(RSD_ROW_CMD_W),
    .BANK_W(RSD_BANK_W),
    .SLOTS(RSD_NUM_SLOTS)
) u_rsd_bank_checker (.*);
