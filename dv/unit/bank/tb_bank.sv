module tb_bank;

  parameter integer NUM_BANKS = 48;
  parameter integer ROW_W = 15;

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer BG_COUNT = 4;
  localparam longint NEVER = -64'sd1000000000000;
  localparam longint REOPEN_PS = 6 * RSD_SLOT_PS;

  // COMMAND KINDS OF THE MODEL
  typedef enum int {
    K_ACT,
    K_PRE,
    K_REFPB,
    K_RD,
    K_WR,
    K_PREA,
    K_REFAB,
    K_MRS,
    K_SRE,
    K_SRX
  } kind_t;

  // CLOCK AND RESET
  bit clk = 1'b0;
  bit rst_n = 1'b0;
  longint cycle = 0;  // index of the clock whose commands are on the port

  always #1250 clk = ~clk;  // 1 ps time unit, 2.5 ns clock

  // TIMING SET IN PICOSECONDS
  longint t_rcd, t_rp, t_ras, t_rc, t_rrds, t_rrdl, t_faw, t_ccds, t_ccdl, t_rtp;
  longint t_rd2wr, t_wr2rds, t_wr2rdl, t_wr2pre, t_rfcpb, t_rfcab, t_rrefd, t_xs, t_ckesr, t_mrd;

  logic [RSD_TIMER_W-1:0] cfg_t_rcd, cfg_t_rp, cfg_t_ras, cfg_t_rc, cfg_t_rrds, cfg_t_rrdl;
  logic [RSD_TIMER_W-1:0] cfg_t_faw, cfg_t_ccdl, cfg_t_rtp, cfg_t_rd2wr, cfg_t_wr2rds;
  logic [RSD_TIMER_W-1:0] cfg_t_wr2rdl, cfg_t_wr2pre, cfg_t_rfcpb, cfg_t_rfcab, cfg_t_rrefd;
  logic [RSD_TIMER_W-1:0] cfg_t_xs, cfg_t_ckesr, cfg_t_mrd;

  function automatic logic [RSD_TIMER_W-1:0] to_slots(longint ps);
    return RSD_TIMER_W'((ps + RSD_SLOT_PS - 1) / RSD_SLOT_PS);
  endfunction

  // The default set drives the include's own slot counts, so a wrong
  // derivation shows up against the picosecond model.
  task automatic load_default_timing();
    t_rcd = RSD_TRCD_PS;
    t_rp = RSD_TRP_PS;
    t_ras = RSD_TRAS_PS;
    t_rc = RSD_TRC_PS;
    t_rrds = RSD_TRRDS_PS;
    t_rrdl = RSD_TRRDL_PS;
    t_faw = RSD_TFAW_PS;
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = RSD_TCCDL_PS;
    t_rtp = RSD_TRTP_PS;
    t_rd2wr = RSD_TRD2WR_PS;
    t_wr2rds = RSD_TWR2RDS_PS;
    t_wr2rdl = RSD_TWR2RDL_PS;
    t_wr2pre = RSD_TWR2PRE_PS;
    t_rfcpb = RSD_TRFCPB_PS;
    t_rfcab = RSD_TRFCAB_PS;
    t_rrefd = RSD_TRREFD_PS;
    t_xs = RSD_TXS_PS;
    t_ckesr = RSD_TCKESR_PS;
    t_mrd = RSD_TMRD_PS;
    cfg_t_rcd = RSD_TRCD_SL;
    cfg_t_rp = RSD_TRP_SL;
    cfg_t_ras = RSD_TRAS_SL;
    cfg_t_rc = RSD_TRC_SL;
    cfg_t_rrds = RSD_TRRDS_SL;
    cfg_t_rrdl = RSD_TRRDL_SL;
    cfg_t_faw = RSD_TFAW_SL;
    cfg_t_ccdl = RSD_TCCDL_SL;
    cfg_t_rtp = RSD_TRTP_SL;
    cfg_t_rd2wr = RSD_TRD2WR_SL;
    cfg_t_wr2rds = RSD_TWR2RDS_SL;
    cfg_t_wr2rdl = RSD_TWR2RDL_SL;
    cfg_t_wr2pre = RSD_TWR2PRE_SL;
    cfg_t_rfcpb = RSD_TRFCPB_SL;
    cfg_t_rfcab = RSD_TRFCAB_SL;
    cfg_t_rrefd = RSD_TRREFD_SL;
    cfg_t_xs = RSD_TXS_SL;
    cfg_t_ckesr = RSD_TCKESR_SL;
    cfg_t_mrd = RSD_TMRD_SL;
  endtask

  // Odd slot counts and fractional slots everywhere, with short refresh and
  // self-refresh times so that the random stream reaches them often.
  task automatic load_odd_timing();
    t_rcd = 13000;
    t_rp = 15600;
    t_ras = 29000;
    t_rc = 44600;
    t_rrds = 2600;
    t_rrdl = 5000;
    t_faw = 16000;
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = 3750;
    t_rtp = 6000;
    t_rd2wr = 11500;
    t_wr2rds = 9000;
    t_wr2rdl = 12600;
    t_wr2pre = 21000;
    t_rfcpb = 20000;
    t_rfcab = 40000;
    t_rrefd = 8800;
    t_xs = 30000;
    t_ckesr = 7500;
    t_mrd = 10000;
    cfg_t_rcd = to_slots(t_rcd);
    cfg_t_rp = to_slots(t_rp);
    cfg_t_ras = to_slots(t_ras);
    cfg_t_rc = to_slots(t_rc);
    cfg_t_rrds = to_slots(t_rrds);
    cfg_t_rrdl = to_slots(t_rrdl);
    cfg_t_faw = to_slots(t_faw);
    cfg_t_ccdl = to_slots(t_ccdl);
    cfg_t_rtp = to_slots(t_rtp);
    cfg_t_rd2wr = to_slots(t_rd2wr);
    cfg_t_wr2rds = to_slots(t_wr2rds);
    cfg_t_wr2rdl = to_slots(t_wr2rdl);
    cfg_t_wr2pre = to_slots(t_wr2pre);
    cfg_t_rfcpb = to_slots(t_rfcpb);
    cfg_t_rfcab = to_slots(t_rfcab);
    cfg_t_rrefd = to_slots(t_rrefd);
    cfg_t_xs = to_slots(t_xs);
    cfg_t_ckesr = to_slots(t_ckesr);
    cfg_t_mrd = to_slots(t_mrd);
  endtask

  // A set that breaks every usual relation between limits: tRC below tRAS
  // and below tRAS plus tRP, tRRDL below tRRDS, tFAW below four tRRDS, the
  // same-group write to read below the other group, tRFCpb below tRC and
  // tRREFD above tRFCpb.
  task automatic load_skew_timing();
    t_rcd = 2500;
    t_rp = 30000;
    t_ras = 40000;
    t_rc = 20000;
    t_rrds = 6000;
    t_rrdl = 2500;
    t_faw = 5000;
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = 1250;
    t_rtp = 12000;
    t_rd2wr = 1250;
    t_wr2rds = 15000;
    t_wr2rdl = 3750;
    t_wr2pre = 2500;
    t_rfcpb = 3000;
    t_rfcab = 5000;
    t_rrefd = 40000;
    t_xs = 2500;
    t_ckesr = 50000;
    t_mrd = 0;
    slots_from_ps();
  endtask

  // Every limit zero.
  task automatic load_zero_timing();
    t_rcd = 0;
    t_rp = 0;
    t_ras = 0;
    t_rc = 0;
    t_rrds = 0;
    t_rrdl = 0;
    t_faw = 0;
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = 0;
    t_rtp = 0;
    t_rd2wr = 0;
    t_wr2rds = 0;
    t_wr2rdl = 0;
    t_wr2pre = 0;
    t_rfcpb = 0;
    t_rfcab = 0;
    t_rrefd = 0;
    t_xs = 0;
    t_ckesr = 0;
    t_mrd = 0;
    slots_from_ps();
  endtask

  // Long limits up to the 511-slot field, where the sums through an
  // auto-precharge pass 511 slots (tRAS plus tRP, tRTP plus tRP and write
  // to precharge plus tRP).
  task automatic load_wide_timing();
    t_rcd = 100000;
    t_rp = 500000;
    t_ras = 600000;
    t_rc = 50000;
    t_rrds = 2500;
    t_rrdl = 5000;
    t_faw = 200000;
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = 20000;
    t_rtp = 630000;
    t_rd2wr = 50000;
    t_wr2rds = 30000;
    t_wr2rdl = 60000;
    t_wr2pre = 638750;
    t_rfcpb = 300000;
    t_rfcab = 638750;
    t_rrefd = 20000;
    t_xs = 638750;
    t_ckesr = 600000;
    t_mrd = 100000;
    slots_from_ps();
  endtask

  // Each limit drawn on its own from the seed, mostly short and sometimes
  // up to the longest the field holds, with no relation kept between them.
  function automatic longint random_limit();
    int unsigned r = rnd();
    case (r % 8)
      0: return 0;
      1: return longint'(rnd() % 638751);
      default: return longint'(rnd() % 40001);
    endcase
  endfunction

  task automatic load_random_timing();
    t_rcd = random_limit();
    t_rp = random_limit();
    t_ras = random_limit();
    t_rc = random_limit();
    t_rrds = random_limit();
    t_rrdl = random_limit();
    t_faw = random_limit();
    t_ccds = RSD_TCCDS_PS;
    t_ccdl = random_limit();
    t_rtp = random_limit();
    t_rd2wr = random_limit();
    t_wr2rds = random_limit();
    t_wr2rdl = random_limit();
    t_wr2pre = random_limit();
    t_rfcpb = random_limit();
    t_rfcab = random_limit();
    t_rrefd = random_limit();
    t_xs = random_limit();
    t_ckesr = random_limit();
    t_mrd = random_limit();
    slots_from_ps();
    $display("INFO random timing set in ps: tRCD %0d tRP %0d tRAS %0d tRC %0d tRRDS %0d tRRDL %0d tFAW %0d tCCDL %0d tRTP %0d RD2WR %0d WR2RDS %0d WR2RDL %0d WR2PRE %0d tRFCpb %0d tRFCab %0d tRREFD %0d tXS %0d tCKESR %0d tMRD %0d",
             t_rcd, t_rp, t_ras, t_rc, t_rrds, t_rrdl, t_faw, t_ccdl, t_rtp, t_rd2wr, t_wr2rds,
             t_wr2rdl, t_wr2pre, t_rfcpb, t_rfcab, t_rrefd, t_xs, t_ckesr, t_mrd);
  endtask

  task automatic slots_from_ps();
    cfg_t_rcd = to_slots(t_rcd);
    cfg_t_rp = to_slots(t_rp);
    cfg_t_ras = to_slots(t_ras);
    cfg_t_rc = to_slots(t_rc);
    cfg_t_rrds = to_slots(t_rrds);
    cfg_t_rrdl = to_slots(t_rrdl);
    cfg_t_faw = to_slots(t_faw);
    cfg_t_ccdl = to_slots(t_ccdl);
    cfg_t_rtp = to_slots(t_rtp);
    cfg_t_rd2wr = to_slots(t_rd2wr);
    cfg_t_wr2rds = to_slots(t_wr2rds);
    cfg_t_wr2rdl = to_slots(t_wr2rdl);
    cfg_t_wr2pre = to_slots(t_wr2pre);
    cfg_t_rfcpb = to_slots(t_rfcpb);
    cfg_t_rfcab = to_slots(t_rfcab);
    cfg_t_rrefd = to_slots(t_rrefd);
    cfg_t_xs = to_slots(t_xs);
    cfg_t_ckesr = to_slots(t_ckesr);
    cfg_t_mrd = to_slots(t_mrd);
  endtask

  // PORT COMMANDS
  logic sc_row_valid;
  logic [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  logic [RSD_BANK_W-1:0] sc_row_bank;
  logic [ROW_W-1:0] sc_row_row;
  logic [SLOTS-1:0] sc_col_valid;
  logic [SLOTS-1:0] sc_col_write;
  logic [SLOTS-1:0] sc_col_ap;
  logic [SLOTS*RSD_BANK_W-1:0] sc_col_bank;

  // Plan for the next clock, written at the falling edge.
  logic plan_row_valid;
  logic [RSD_ROW_CMD_W-1:0] plan_row_cmd;
  logic [RSD_BANK_W-1:0] plan_row_bank;
  logic [ROW_W-1:0] plan_row_row;
  logic [SLOTS-1:0] plan_col_valid;
  logic [SLOTS-1:0] plan_col_write;
  logic [SLOTS-1:0] plan_col_ap;
  logic [SLOTS*RSD_BANK_W-1:0] plan_col_bank;

  wire [NUM_BANKS-1:0] bk_open;
  wire [NUM_BANKS*ROW_W-1:0] bk_row;
  wire [NUM_BANKS-1:0] bk_act_ok;
  wire [NUM_BANKS-1:0] bk_idle;
  wire [NUM_BANKS-1:0] bk_pre_ok;
  wire [NUM_BANKS-1:0] bk_refpb_ok;
  wire [SLOTS*NUM_BANKS-1:0] bk_rd_ok;
  wire [SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  wire bk_prea_ok;
  wire bk_refab_ok;
  wire bk_mrs_ok;
  wire bk_sre_ok;
  wire bk_srx_ok;
  wire bk_in_sr;

  rsd_bank #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W(ROW_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(cfg_t_rcd),
      .cfg_t_rp(cfg_t_rp),
      .cfg_t_ras(cfg_t_ras),
      .cfg_t_rc(cfg_t_rc),
      .cfg_t_rrds(cfg_t_rrds),
      .cfg_t_rrdl(cfg_t_rrdl),
      .cfg_t_faw(cfg_t_faw),
      .cfg_t_ccdl(cfg_t_ccdl),
      .cfg_t_rtp(cfg_t_rtp),
      .cfg_t_rd2wr(cfg_t_rd2wr),
      .cfg_t_wr2rds(cfg_t_wr2rds),
      .cfg_t_wr2rdl(cfg_t_wr2rdl),
      .cfg_t_wr2pre(cfg_t_wr2pre),
      .cfg_t_rfcpb(cfg_t_rfcpb),
      .cfg_t_rfcab(cfg_t_rfcab),
      .cfg_t_rrefd(cfg_t_rrefd),
      .cfg_t_xs(cfg_t_xs),
      .cfg_t_ckesr(cfg_t_ckesr),
      .cfg_t_mrd(cfg_t_mrd),
      .sc_row_valid(sc_row_valid),
      .sc_row_cmd(sc_row_cmd),
      .sc_row_bank(sc_row_bank),
      .sc_row_row(sc_row_row),
      .sc_col_valid(sc_col_valid),
      .sc_col_write(sc_col_write),
      .sc_col_ap(sc_col_ap),
      .sc_col_bank(sc_col_bank),
      .bk_open(bk_open),
      .bk_row(bk_row),
      .bk_act_ok(bk_act_ok),
      .bk_idle(bk_idle),
      .bk_pre_ok(bk_pre_ok),
      .bk_refpb_ok(bk_refpb_ok),
      .bk_rd_ok(bk_rd_ok),
      .bk_wr_ok(bk_wr_ok),
      .bk_prea_ok(bk_prea_ok),
      .bk_refab_ok(bk_refab_ok),
      .bk_mrs_ok(bk_mrs_ok),
      .bk_sre_ok(bk_sre_ok),
      .bk_srx_ok(bk_srx_ok),
      .bk_in_sr(bk_in_sr)
  );

  // ERROR ACCOUNTING
  string test_name;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // PICOSECOND MODEL
  // Times are those of the commands themselves. The model knows nothing of
  // slot counts except the clock and slot period.
  bit m_open[NUM_BANKS];
  int m_row[NUM_BANKS];
  longint m_act[NUM_BANKS];
  longint m_pre[NUM_BANKS];  // explicit PRE or PREA
  bit m_unknown[NUM_BANKS];  // no ACT, PRE, PREA or REFpb since reset
  longint m_autopre[NUM_BANKS];  // start of an auto-precharge inside the device
  longint m_reopen[NUM_BANKS];  // next ACT after it, from slot-rounded registers
  longint m_close[NUM_BANKS];  // last PRE, PREA or auto-precharge column that closed the bank
  longint m_rd[NUM_BANKS];
  longint m_wr[NUM_BANKS];
  longint m_refpb[NUM_BANKS];
  longint m_bg_col[BG_COUNT];
  longint m_bg_wr[BG_COUNT];
  longint m_bg_act[BG_COUNT];
  longint m_col, m_rd_any, m_wr_any, m_act_any, m_refpb_any, m_refab, m_mrs, m_srx, m_sre;
  int m_refpb_bank;  // bank of the last REFpb
  longint m_act_hist[4];  // newest first
  bit m_in_sr;

  function automatic void model_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      m_open[b] = 0;
      m_unknown[b] = 1;
      m_row[b] = 0;
      m_act[b] = NEVER;
      m_pre[b] = NEVER;
      m_autopre[b] = NEVER;
      m_reopen[b] = NEVER;
      m_close[b] = NEVER;
      m_rd[b] = NEVER;
      m_wr[b] = NEVER;
      m_refpb[b] = NEVER;
    end
    for (int g = 0; g < BG_COUNT; g++) begin
      m_bg_col[g] = NEVER;
      m_bg_wr[g]  = NEVER;
      m_bg_act[g] = NEVER;
    end
    m_col = NEVER;
    m_rd_any = NEVER;
    m_wr_any = NEVER;
    m_act_any = NEVER;
    m_refpb_any = NEVER;
    m_refpb_bank = -1;
    m_refab = NEVER;
    m_mrs = NEVER;
    m_srx = NEVER;
    m_sre = NEVER;
    for (int i = 0; i < 4; i++) m_act_hist[i] = NEVER;
    m_in_sr = 0;
  endfunction

  function automatic int bg_of(int b);
    return (b >> 2) & 3;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint slot_time(longint ps);
    return longint'(to_slots(ps)) * RSD_SLOT_PS;
  endfunction

  function automatic longint rd_to_act_ps();
    return slot_time(t_rtp) + slot_time(t_rp);
  endfunction

  function automatic longint wr_to_act_ps();
    return slot_time(t_wr2pre) + slot_time(t_rp);
  endfunction

  function automatic longint act_to_act_ps();
    return slot_time(t_ras) + slot_time(t_rp);
  endfunction

  // The design gets each limit as a register of whole slots, so an ACT
  // after an auto-precharge can only wait for sums of two rounded registers
  // (tRAS plus tRP from the ACT, and the column's limit plus tRP). The
  // rounded time allows exactly that and nothing else.
  function automatic longint precharged_at(int b, bit rounded);
    longint t = max2(m_pre[b] + t_rp, m_act[b] + t_rc);
    if (m_autopre[b] != NEVER) t = max2(t, m_autopre[b] + t_rp);
    if (m_autopre[b] != NEVER && rounded) t = max2(t, m_reopen[b]);
    // The controller reopens a bank no sooner than six slots after it closed, whatever tRP holds.
    if (m_close[b] != NEVER) t = max2(t, m_close[b] + REOPEN_PS);
    return max2(t, m_refpb[b] + t_rfcpb);
  endfunction

  function automatic longint channel_free_at();
    return max2(max2(m_refab + t_rfcab, m_mrs + t_mrd), m_srx + t_xs);
  endfunction

  // Whether kind k to bank b at time t breaks no rule. Column kinds use the
  // slot in t. Same-clock rules are the scheduler's and are checked apart.
  function automatic bit legal(kind_t k, int b, longint t, bit rounded);
    longint e;
    if (m_in_sr) return (k == K_SRX) && (t >= m_sre + t_ckesr);
    if (t < channel_free_at()) return 0;
    case (k)
      K_ACT: begin
        if (m_open[b]) return 0;
        e = precharged_at(b, rounded);
        e = max2(e, m_act_any + t_rrds);
        e = max2(e, m_bg_act[bg_of(b)] + t_rrdl);
        e = max2(e, m_act_hist[3] + t_faw);
        if (m_refpb_bank != b) e = max2(e, m_refpb_any + t_rrefd);
        return t >= e;
      end
      K_REFPB: begin
        if (m_open[b]) return 0;
        e = precharged_at(b, rounded);
        if (m_refpb_bank != b) e = max2(e, m_refpb_any + t_rrefd);
        return t >= e;
      end
      K_PRE: begin
        if (!m_open[b]) return 0;
        e = max2(m_act[b] + t_ras, max2(m_rd[b] + t_rtp, m_wr[b] + t_wr2pre));
        return t >= e;
      end
      K_RD, K_WR: begin
        if (!m_open[b]) return 0;
        e = max2(m_act[b] + t_rcd, max2(m_bg_col[bg_of(b)] + t_ccdl, m_col + t_ccds));
        if (k == K_RD) begin
          e = max2(e, max2(m_bg_wr[bg_of(b)] + t_wr2rdl, m_wr_any + t_wr2rds));
        end else begin
          e = max2(e, m_rd_any + t_rd2wr);
        end
        return t >= e;
      end
      K_PREA: begin
        // PREA would cut short a pending auto-precharge or a running REFpb.
        for (int i = 0; i < NUM_BANKS; i++) begin
          if (m_open[i] && !legal(K_PRE, i, t, rounded)) return 0;
          if (!m_open[i] && (t < m_autopre[i] || t < m_refpb[i] + t_rfcpb)) return 0;
        end
        return 1;
      end
      K_REFAB, K_MRS, K_SRE: begin
        for (int i = 0; i < NUM_BANKS; i++) begin
          if (m_open[i] || t < precharged_at(i, rounded)) return 0;
        end
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  function automatic void model_issue(kind_t k, int b, int row, bit ap, longint t);
    int g = bg_of(b);
    if (k inside {K_ACT, K_PRE, K_REFPB}) m_unknown[b] = 0;
    case (k)
      K_ACT: begin
        m_open[b] = 1;
        m_row[b] = row;
        m_act[b] = t;
        m_rd[b] = NEVER;
        m_wr[b] = NEVER;
        m_act_any = t;
        m_bg_act[g] = t;
        for (int i = 3; i > 0; i--) m_act_hist[i] = m_act_hist[i-1];
        m_act_hist[0] = t;
      end
      K_PRE: begin
        m_open[b] = 0;
        m_pre[b] = t;
        m_close[b] = t;
      end
      K_PREA: begin
        // A bank not seen since reset may still be open in the DRAM, so the PREA precharges it too.
        for (int i = 0; i < NUM_BANKS; i++) begin
          if (m_open[i] || m_unknown[i]) begin
            m_open[i] = 0;
            m_pre[i] = t;
            m_close[i] = t;
          end
          m_unknown[i] = 0;
        end
      end
      K_REFPB: begin
        m_refpb[b]   = t;
        m_refpb_any  = t;
        m_refpb_bank = b;
      end
      K_RD, K_WR: begin
        m_col = t;
        m_bg_col[g] = t;
        if (k == K_RD) begin
          m_rd[b]  = t;
          m_rd_any = t;
        end else begin
          m_wr[b] = t;
          m_wr_any = t;
          m_bg_wr[g] = t;
        end
        // Auto-precharge waits for tRAS and for every column since the ACT.
        if (ap) begin
          m_open[b] = 0;
          m_close[b] = t;
          m_autopre[b] = max2(m_act[b] + t_ras, max2(m_rd[b] + t_rtp, m_wr[b] + t_wr2pre));
          m_reopen[b] = max2(m_act[b] + act_to_act_ps(),
                             max2(m_rd[b] + rd_to_act_ps(), m_wr[b] + wr_to_act_ps()));
        end
      end
      K_REFAB: m_refab = t;
      K_MRS:   m_mrs = t;
      K_SRE: begin
        m_sre   = t;
        m_in_sr = 1;
      end
      K_SRX: begin
        m_srx   = t;
        m_in_sr = 0;
      end
      default: ;
    endcase
  endfunction

  function automatic kind_t row_kind(logic [RSD_ROW_CMD_W-1:0] cmd);
    case (cmd)
      RSD_CMD_ACT: return K_ACT;
      RSD_CMD_PRE: return K_PRE;
      RSD_CMD_PREA: return K_PREA;
      RSD_CMD_REFPB: return K_REFPB;
      RSD_CMD_REFAB: return K_REFAB;
      RSD_CMD_MRS: return K_MRS;
      RSD_CMD_SRE: return K_SRE;
      default: return K_SRX;
    endcase
  endfunction

  function automatic void dump_bank(int b, longint t);
    $display("  bank %0d at %0d ps: open %0d act %0d pre %0d autopre %0d rd %0d wr %0d refpb %0d",
             b, t, m_open[b], m_act[b], m_pre[b], m_autopre[b], m_rd[b], m_wr[b], m_refpb[b]);
    $display("  channel: refab %0d mrs %0d srx %0d sre %0d act %0d faw %0d", m_refab, m_mrs, m_srx,
             m_sre, m_act_any, m_act_hist[3]);
  endfunction

  // FLAG CHECK
  // Every flag of every bank is held against the model each clock: a flag
  // that is set must be legal, and a command that is legal must have its
  // flag set, up to the register rounding of precharged_at.
  longint rounding_waits = 0;

  function automatic void check_flag(string what, bit flag, kind_t k, int b, longint t);
    bit exact = legal(k, b, t, 0);
    bit rounded = legal(k, b, t, 1);
    if (flag && !exact) fail($sformatf("%s set but illegal (optimistic)", what));
    if (!flag && rounded) begin
      fail($sformatf("%s clear but legal (pessimistic)", what));
      if (errors <= 3) dump_bank(b, t);
    end
    if (!flag && exact && !rounded) rounding_waits++;
  endfunction

  // bk_idle is the ACT rule of the bank alone, without the channel limits.
  function automatic void check_idle(int b, longint t);
    bit exact, rounded;
    if (m_in_sr) return;
    exact = !m_open[b] && (t >= precharged_at(b, 0));
    rounded = !m_open[b] && (t >= precharged_at(b, 1));
    if (bk_idle[b] && !exact) fail($sformatf("idle[%0d] set but the bank cannot take an ACT", b));
    if (!bk_idle[b] && rounded) fail($sformatf("idle[%0d] clear but the bank can take an ACT", b));
  endfunction

  function automatic void check_flags();
    longint t0 = cycle * RSD_CLOCK_PS;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bk_open[b] !== m_open[b]) fail($sformatf("bk_open[%0d] = %b", b, bk_open[b]));
      if (m_open[b] && (bk_row[b*ROW_W+:ROW_W] !== ROW_W'(m_row[b])))
        fail($sformatf("bk_row[%0d] = %0h, expected %0h", b, bk_row[b*ROW_W+:ROW_W], m_row[b]));
      check_flag($sformatf("act_ok[%0d]", b), bk_act_ok[b], K_ACT, b, t0);
      check_idle(b, t0);
      check_flag($sformatf("pre_ok[%0d]", b), bk_pre_ok[b], K_PRE, b, t0);
      check_flag($sformatf("refpb_ok[%0d]", b), bk_refpb_ok[b], K_REFPB, b, t0);
      for (int s = 0; s < SLOTS; s++) begin
        check_flag($sformatf("rd_ok[%0d][%0d]", s, b), bk_rd_ok[s*NUM_BANKS+b], K_RD, b,
                   t0 + s * RSD_SLOT_PS);
        check_flag($sformatf("wr_ok[%0d][%0d]", s, b), bk_wr_ok[s*NUM_BANKS+b], K_WR, b,
                   t0 + s * RSD_SLOT_PS);
      end
    end
    check_flag("prea_ok", bk_prea_ok, K_PREA, 0, t0);
    check_flag("refab_ok", bk_refab_ok, K_REFAB, 0, t0);
    check_flag("mrs_ok", bk_mrs_ok, K_MRS, 0, t0);
    check_flag("sre_ok", bk_sre_ok, K_SRE, 0, t0);
    check_flag("srx_ok", bk_srx_ok, K_SRX, 0, t0);
    if (bk_in_sr !== m_in_sr) fail($sformatf("bk_in_sr = %b", bk_in_sr));
  endfunction

  // COMMAND CHECK
  // Each command on the port is checked against the model, in time order,
  // together with the same-clock rules of the scheduler.
  longint issued[10];

  function automatic void check_and_record();
    longint t0 = cycle * RSD_CLOCK_PS;
    kind_t rk;
    int rb;
    rk = row_kind(plan_row_cmd);
    rb = int'(plan_row_bank);
    if (plan_row_valid) begin
      if (!legal(rk, rb, t0, 0)) fail($sformatf("%s to bank %0d breaks timing", rk.name(), rb));
      issued[rk]++;
    end
    for (int s = 0; s < SLOTS; s++) begin
      int cb = int'(plan_col_bank[s*RSD_BANK_W+:RSD_BANK_W]);
      kind_t ck = plan_col_write[s] ? K_WR : K_RD;
      if (!plan_col_valid[s]) continue;
      if (plan_row_valid && (rk inside {K_PREA, K_REFAB, K_MRS, K_SRE, K_SRX}))
        fail("column command shares a clock with an all-bank command");
      if (plan_row_valid && (rk inside {K_ACT, K_PRE, K_REFPB}) && cb == rb)
        fail("column command to the row command's bank");
      if (cb >= NUM_BANKS) fail("column command to a bank out of range");
      if (!legal(ck, cb, t0 + s * RSD_SLOT_PS, 0))
        fail($sformatf("%s slot %0d to bank %0d breaks timing", ck.name(), s, cb));
      issued[ck]++;
    end
    if (plan_col_valid == 2'b11) begin
      if (plan_col_write[0] != plan_col_write[1]) fail("two column directions in one clock");
      if (bg_of(
              int'(plan_col_bank[0+:RSD_BANK_W])
          ) == bg_of(
              int'(plan_col_bank[RSD_BANK_W+:RSD_BANK_W])
          ))
        fail("two column commands to one bank group in one clock");
    end

    // Record after every check of the clock, slot 0 first.
    if (plan_row_valid) model_issue(rk, rb, int'(plan_row_row), 0, t0);
    for (int s = 0; s < SLOTS; s++) begin
      if (plan_col_valid[s]) begin
        model_issue(plan_col_write[s] ? K_WR : K_RD, int'(plan_col_bank[s*RSD_BANK_W+:RSD_BANK_W]),
                    0, plan_col_ap[s], t0 + s * RSD_SLOT_PS);
      end
    end
  endfunction

  function automatic void clear_plan();
    plan_row_valid = 0;
    plan_row_cmd = '0;
    plan_row_bank = '0;
    plan_row_row = '0;
    plan_col_valid = '0;
    plan_col_write = '0;
    plan_col_ap = '0;
    plan_col_bank = '0;
  endfunction

  // PORT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      sc_row_valid <= 0;
      sc_row_cmd <= '0;
      sc_row_bank <= '0;
      sc_row_row <= '0;
      sc_col_valid <= '0;
      sc_col_write <= '0;
      sc_col_ap <= '0;
      sc_col_bank <= '0;
      cycle = 0;
    end else begin
      cycle = cycle + 1;
      check_flags();
      check_and_record();
      sc_row_valid <= plan_row_valid;
      sc_row_cmd <= plan_row_cmd;
      sc_row_bank <= plan_row_bank;
      sc_row_row <= plan_row_row;
      sc_col_valid <= plan_col_valid;
      sc_col_write <= plan_col_write;
      sc_col_ap <= plan_col_ap;
      sc_col_bank <= plan_col_bank;
      clear_plan();
    end
  end

  // RANDOM SOURCE
  // A fixed xorshift keeps every run identical across simulators.
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_below(int n);
    return int'(rnd() % n);
  endfunction

  function automatic bit chance(int percent);
    return rnd_below(100) < percent;
  endfunction

  // RANDOM PLANNER
  // Commands are picked only from set flags, as the scheduler does, and
  // are taken as soon as they are legal most of the time so that the
  // timing edges are reached.
  int focus_banks;  // banks in use, fewer banks give more conflicts
  bit write_mode;

  function automatic int pick_bank(bit [NUM_BANKS-1:0] mask);
    int n = 0;
    int pick;
    for (int b = 0; b < focus_banks; b++) if (mask[b]) n++;
    if (n == 0) return -1;
    pick = rnd_below(n);
    for (int b = 0; b < focus_banks; b++) begin
      if (mask[b]) begin
        if (pick == 0) return b;
        pick--;
      end
    end
    return -1;
  endfunction

  // A quiet phase opens no row and closes every bank, so that REFab, MRS
  // and self-refresh become legal now and then. Single PREs are kept rare
  // so that rows are still open when the last REFpb ends and PREA is legal.
  function automatic void plan_quiet();
    int b;
    if (bk_srx_ok) begin
      if (chance(30)) begin
        plan_row_valid = 1;
        plan_row_cmd   = RSD_CMD_SRX;
      end
    end else if (bk_sre_ok && chance(10)) begin
      plan_row_valid = 1;
      plan_row_cmd   = RSD_CMD_SRE;
    end else if (bk_refab_ok && chance(10)) begin
      plan_row_valid = 1;
      plan_row_cmd   = RSD_CMD_REFAB;
    end else if (bk_mrs_ok && chance(10)) begin
      plan_row_valid = 1;
      plan_row_cmd   = RSD_CMD_MRS;
    end else if (bk_prea_ok && (|bk_open) && chance(50)) begin
      plan_row_valid = 1;
      plan_row_cmd   = RSD_CMD_PREA;
    end else begin
      b = pick_bank(bk_pre_ok);
      if (b >= 0 && chance(15)) begin
        plan_row_valid = 1;
        plan_row_cmd   = RSD_CMD_PRE;
        plan_row_bank  = RSD_BANK_W'(b);
      end
    end
  endfunction

  function automatic void plan_random();
    bit [NUM_BANKS-1:0] mask;
    int b;
    int row_bank = -1;
    bit row_all = 0;
    int choice;
    int slot0_bg = -1;

    if (chance(3)) write_mode = ~write_mode;

    // Row slot.
    if (bk_srx_ok && chance(30)) begin
      plan_row_valid = 1;
      plan_row_cmd = RSD_CMD_SRX;
      row_all = 1;
    end else if (chance(85)) begin
      choice = rnd_below(1000);
      if (choice < 4 && bk_sre_ok) begin
        plan_row_valid = 1;
        plan_row_cmd = RSD_CMD_SRE;
        row_all = 1;
      end else if (choice < 10 && bk_refab_ok) begin
        plan_row_valid = 1;
        plan_row_cmd = RSD_CMD_REFAB;
        row_all = 1;
      end else if (choice < 16 && bk_mrs_ok) begin
        plan_row_valid = 1;
        plan_row_cmd = RSD_CMD_MRS;
        row_all = 1;
      end else if (choice < 30 && bk_prea_ok) begin
        plan_row_valid = 1;
        plan_row_cmd = RSD_CMD_PREA;
        row_all = 1;
      end else if (choice < 80) begin
        b = pick_bank(bk_refpb_ok);
        if (b >= 0) begin
          plan_row_valid = 1;
          plan_row_cmd = RSD_CMD_REFPB;
          plan_row_bank = RSD_BANK_W'(b);
          row_bank = b;
        end
      end else if (choice < 300) begin
        b = pick_bank(bk_pre_ok);
        if (b >= 0) begin
          plan_row_valid = 1;
          plan_row_cmd = RSD_CMD_PRE;
          plan_row_bank = RSD_BANK_W'(b);
          row_bank = b;
        end
      end else begin
        b = pick_bank(bk_act_ok);
        if (b >= 0) begin
          plan_row_valid = 1;
          plan_row_cmd = RSD_CMD_ACT;
          plan_row_bank = RSD_BANK_W'(b);
          plan_row_row = ROW_W'(rnd());
          row_bank = b;
        end
      end
    end
    if (row_all) return;

    // Column slots.
    for (int s = 0; s < SLOTS; s++) begin
      if (!chance(90)) continue;
      mask = write_mode ? bk_wr_ok[s*NUM_BANKS+:NUM_BANKS] : bk_rd_ok[s*NUM_BANKS+:NUM_BANKS];
      if (row_bank >= 0) mask[row_bank] = 0;
      for (int i = 0; i < NUM_BANKS; i++) if (slot0_bg >= 0 && bg_of(i) == slot0_bg) mask[i] = 0;
      b = pick_bank(mask);
      if (b < 0) continue;
      plan_col_valid[s] = 1;
      plan_col_write[s] = write_mode;
      plan_col_ap[s] = chance(25);
      plan_col_bank[s*RSD_BANK_W+:RSD_BANK_W] = RSD_BANK_W'(b);
      slot0_bg = bg_of(b);
    end
  endfunction

  // DIRECTED HELPERS
  task automatic next_clock();
    @(negedge clk);
  endtask

  task automatic plan_row(logic [RSD_ROW_CMD_W-1:0] cmd, int b);
    plan_row_valid = 1;
    plan_row_cmd   = cmd;
    plan_row_bank  = RSD_BANK_W'(b);
    plan_row_row   = ROW_W'(b + 1);
  endtask

  task automatic plan_col(int s, bit write, bit ap, int b);
    plan_col_valid[s] = 1;
    plan_col_write[s] = write;
    plan_col_ap[s] = ap;
    plan_col_bank[s*RSD_BANK_W+:RSD_BANK_W] = RSD_BANK_W'(b);
  endtask

  function automatic void expect_flag(string what, bit flag, bit expected);
    if (flag !== expected) fail($sformatf("%s is %b, expected %b", what, flag, expected));
  endfunction

  task automatic reset_dut();
    rst_n = 0;
    clear_plan();
    repeat (2) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
  endtask

  // DIRECTED: ACT THEN RD AT tRCD
  // After an ACT in clock c the read flag of slot s in clock c+n is set
  // exactly when (2n+s) slots cover tRCD.
  task automatic test_act_to_rd();
    int b = (NUM_BANKS > 5) ? 5 : NUM_BANKS - 1;
    bit expected;
    plan_row(RSD_CMD_ACT, b);
    next_clock();  // ACT is on the port, flags are for the next clock
    for (int n = 1; n <= 10; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        expected = (longint'(2 * n + s) * RSD_SLOT_PS >= t_rcd);
        expect_flag($sformatf("rd_ok[%0d] %0d clocks after ACT", s, n), bk_rd_ok[s*NUM_BANKS+b],
                    expected);
        expect_flag($sformatf("wr_ok[%0d] %0d clocks after ACT", s, n), bk_wr_ok[s*NUM_BANKS+b],
                    expected);
      end
      if (bk_rd_ok[b]) begin
        plan_col(0, 0, 1, b);
        next_clock();
        break;
      end
      next_clock();
    end
    if (issued[K_RD] != 1) fail("the read was never issued");
  endtask

  // DIRECTED: ONE BANK GROUP, ONE COLUMN EVERY CLOCK
  // With tCCDL of two slots a bank group takes a column every clock in the
  // same slot, and a slot-1 column keeps slot 0 of the next clock out.
  task automatic test_ccdl_stream();
    int banks[2] = '{0, 1};  // bank group 0
    plan_row(RSD_CMD_ACT, banks[0]);
    next_clock();
    repeat (2) next_clock();
    plan_row(RSD_CMD_ACT, banks[1]);
    next_clock();
    while (!bk_rd_ok[banks[1]]) next_clock();
    for (int n = 0; n < 16; n++) begin
      expect_flag($sformatf("rd_ok[0] bank %0d in read %0d", banks[n%2], n), bk_rd_ok[banks[n%2]],
                  1);
      plan_col(0, 0, 0, banks[n%2]);
      next_clock();
    end
    for (int n = 0; n < 16; n++) begin
      expect_flag($sformatf("rd_ok[1] bank %0d in read %0d", banks[n%2], n),
                  bk_rd_ok[NUM_BANKS+banks[n%2]], 1);
      plan_col(1, 0, 0, banks[n%2]);
      next_clock();
      expect_flag("rd_ok[0] one slot after a slot-1 read of the group", bk_rd_ok[banks[0]], 0);
      expect_flag("rd_ok[0] one slot after a slot-1 read of the group", bk_rd_ok[banks[1]], 0);
    end
    if (issued[K_RD] != 32) fail($sformatf("%0d reads issued, expected 32", issued[K_RD]));
  endtask

  // DIRECTED: FOUR ACTS THEN A FIFTH AT tFAW
  // Four banks in four bank groups, then a fifth in the first group, so
  // the fifth waits for tFAW, tRRDS after the fourth and tRRDL after the
  // first. The flag must rise at exactly the first clock that meets all.
  task automatic test_faw();
    int banks[5] = '{0, 4, 8, 12, 1};
    longint act_time[4];
    longint t;
    bit expected;
    if (NUM_BANKS < 16) begin
      fail("tFAW test needs four bank groups");
      return;
    end
    for (int i = 0; i < 4; i++) begin
      while (!bk_act_ok[banks[i]]) next_clock();
      act_time[i] = (cycle + 1) * RSD_CLOCK_PS;
      plan_row(RSD_CMD_ACT, banks[i]);
      next_clock();
    end
    for (int n = 0; n < 20; n++) begin
      t = (cycle + 1) * RSD_CLOCK_PS;
      expected = (t - act_time[0] >= t_faw) && (t - act_time[3] >= t_rrds) &&
          (t - act_time[0] >= t_rrdl);
      expect_flag($sformatf("act_ok of the fifth ACT %0d ps after the first", t - act_time[0]),
                  bk_act_ok[banks[4]], expected);
      if (bk_act_ok[banks[4]]) begin
        plan_row(RSD_CMD_ACT, banks[4]);
        next_clock();
        break;
      end
      next_clock();
    end
    if (issued[K_ACT] != 5) fail($sformatf("%0d ACTs issued, expected 5", issued[K_ACT]));
  endtask

  // DIRECTED: AUTO-PRECHARGE AND WRITE TO READ
  // A write with auto-precharge to a bank, then the next ACT at the first
  // legal clock, and reads to another bank group and the same group at
  // their short and long write-to-read limits.
  task automatic test_turnaround();
    int wb = 0;
    int same_bg = 1;
    int other_bg = 4;
    int wr_clock;
    int act_clock;
    longint col_time;
    longint dt;
    if (NUM_BANKS < 16) begin
      fail("turnaround test needs four bank groups");
      return;
    end
    plan_row(RSD_CMD_ACT, wb);
    act_clock = int'(cycle) + 1;
    next_clock();
    plan_row(RSD_CMD_ACT, other_bg);
    next_clock();
    repeat (2) next_clock();
    plan_row(RSD_CMD_ACT, same_bg);
    next_clock();
    while (!bk_wr_ok[NUM_BANKS+wb] || !bk_rd_ok[same_bg] || !bk_rd_ok[other_bg]) next_clock();
    plan_col(1, 1, 1, wb);
    wr_clock = int'(cycle) + 1;
    next_clock();
    for (int n = 1; n < 12; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dt = longint'(2 * n + s - 1) * RSD_SLOT_PS;
        expect_flag($sformatf("rd_ok[%0d] other group %0d clocks after WR", s, n),
                    bk_rd_ok[s*NUM_BANKS+other_bg], dt >= t_wr2rds);
        expect_flag($sformatf("rd_ok[%0d] same group %0d clocks after WR", s, n),
                    bk_rd_ok[s*NUM_BANKS+same_bg], dt >= t_wr2rdl);
      end
      next_clock();
    end
    col_time = longint'(wr_clock) * RSD_CLOCK_PS + RSD_SLOT_PS;
    expect_reopen("write with auto-precharge", wb, act_clock, col_time, wr_to_act_ps());
  endtask

  // Waits for the ACT flag of bank b after a column with auto-precharge at
  // col_time and fails unless it rises in the first clock that meets tRC
  // and tRAS plus tRP from the ACT and the column's limit through the
  // precharge and tRP.
  task automatic expect_reopen(string what, int b, int act_clock, longint col_time,
                               longint col_to_act);
    longint act_time = longint'(act_clock) * RSD_CLOCK_PS;
    longint due = max2(max2(act_time + t_rc, act_time + act_to_act_ps()), col_time + col_to_act);
    longint due_clock = (due + RSD_CLOCK_PS - 1) / RSD_CLOCK_PS;
    string msg;
    int n = 0;
    while (!bk_act_ok[b] && n < 64) begin
      next_clock();
      n++;
    end
    msg = $sformatf("ACT after a %s allowed in clock %0d", what, cycle + 1);
    if (cycle + 1 != due_clock) fail($sformatf("%s, due in clock %0d", msg, due_clock));
    $display("INFO ACT to ACT through a %s: %0d clocks", what, cycle + 1 - act_clock);
  endtask

  // DIRECTED: REOPEN AFTER AUTO-PRECHARGE
  // A read with auto-precharge in slot 0 at tRCD, then a write with
  // auto-precharge in slot 1 at tRCD, each followed by the next ACT of the
  // bank at the first clock the flag allows.
  task automatic test_reopen();
    int b = (NUM_BANKS > 5) ? 5 : NUM_BANKS - 1;
    int act_clock;
    longint col_time;
    plan_row(RSD_CMD_ACT, b);
    act_clock = int'(cycle) + 1;
    next_clock();
    while (!bk_rd_ok[b]) next_clock();
    plan_col(0, 0, 1, b);
    col_time = (longint'(cycle) + 1) * RSD_CLOCK_PS;
    next_clock();
    expect_reopen("read with auto-precharge", b, act_clock, col_time, rd_to_act_ps());

    plan_row(RSD_CMD_ACT, b);
    act_clock = int'(cycle) + 1;
    next_clock();
    while (!bk_wr_ok[NUM_BANKS+b]) next_clock();
    plan_col(1, 1, 1, b);
    col_time = (longint'(cycle) + 1) * RSD_CLOCK_PS + RSD_SLOT_PS;
    next_clock();
    expect_reopen("write with auto-precharge", b, act_clock, col_time, wr_to_act_ps());
    plan_row(RSD_CMD_ACT, b);
    next_clock();
    if (issued[K_ACT] != 3) fail($sformatf("%0d ACTs issued, expected 3", issued[K_ACT]));
  endtask

  // RANDOM RUN
  // Quiet phases last 200 clocks, or three times the longest limit where
  // that is longer, so that every bank can close and settle in them.
  function automatic int quiet_clocks();
    longint longest = 0;
    longint limits[19] = '{t_rcd, t_rp, t_ras, t_rc, t_rrds, t_rrdl, t_faw, t_ccdl, t_rtp, t_rd2wr,
                           t_wr2rds, t_wr2rdl, t_wr2pre, t_rfcpb, t_rfcab, t_rrefd, t_xs, t_ckesr,
                           t_mrd};
    foreach (limits[i]) longest = max2(longest, limits[i]);
    longest = (longest + RSD_CLOCK_PS - 1) / RSD_CLOCK_PS;
    return (longest > 150) ? 3 * int'(longest) : 200;
  endfunction

  task automatic run_random(int clocks, int banks, int reset_every);
    int quiet = quiet_clocks();
    focus_banks = banks;
    for (int n = 0; n < clocks; n++) begin
      if (reset_every > 0 && n > 0 && n % reset_every == 0) begin
        // Reset in mid-traffic, then commands from the first clock after it.
        rst_n = 0;
        clear_plan();
        @(negedge clk);
        rst_n = 1;
      end
      if (n % (1300 + quiet) >= 1300) plan_quiet();
      else plan_random();
      next_clock();
    end
  endtask

  // MAIN
  int seed;
  string timing_set;
  string label;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timing=%s", timing_set)) timing_set = "default";
    rng_state = 32'h9e37_79b9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    for (int i = 0; i < 10; i++) issued[i] = 0;
    write_mode = 0;
    case (timing_set)
      "default": load_default_timing();
      "odd": load_odd_timing();
      "skew": load_skew_timing();
      "zero": load_zero_timing();
      "wide": load_wide_timing();
      "random": load_random_timing();
      default: fail($sformatf("unknown timing set %s", timing_set));
    endcase
    clear_plan();
    reset_dut();
    for (int i = 0; i < 10; i++) issued[i] = 0;

    label = $sformatf("%s_%s_%0d", test_name, timing_set, NUM_BANKS);
    case (test_name)
      "act_to_rd": test_act_to_rd();
      "ccdl_stream": test_ccdl_stream();
      "faw": test_faw();
      "turnaround": test_turnaround();
      "reopen": test_reopen();
      "random": run_random(60000, NUM_BANKS, 0);
      "random_few": run_random(60000, (NUM_BANKS < 8) ? NUM_BANKS : 8, 0);
      "random_reset": run_random(30000, NUM_BANKS, 2503);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) next_clock();

    // A random run that never reached a command kind checks too little.
    if (test_name.substr(0, 5) == "random") begin
      for (int k = 0; k < 10; k++) begin
        kind_t kk;
        kk = kind_t'(k);
        if (issued[k] == 0) fail($sformatf("no %s issued", kk.name()));
      end
    end
    $display(
        "INFO %s: ACT %0d PRE %0d REFpb %0d RD %0d WR %0d PREA %0d REFab %0d MRS %0d SRE %0d SRX %0d, flags held by register rounding %0d times",
        label, issued[K_ACT], issued[K_PRE], issued[K_REFPB], issued[K_RD], issued[K_WR],
        issued[K_PREA], issued[K_REFAB], issued[K_MRS], issued[K_SRE], issued[K_SRX],
        rounding_waits);
    if (errors == 0) begin
      $display("PASS %s", label);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", label, errors, first_error);
      $fatal(1);
    end
  end

endmodule
