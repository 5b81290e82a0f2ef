// Per-PC bank state and timing windows in 1.25 ns slot units.
module rsd_bank #(
    parameter integer NUM_BANKS = 48,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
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
    cfg_t_xs,
    cfg_t_ckesr,
    cfg_t_mrd,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_col_valid,
    sc_col_write,
    sc_col_ap,
    sc_col_bank,
    bk_open,
    bk_row,
    bk_act_ok,
    bk_idle,
    bk_pre_ok,
    bk_refpb_ok,
    bk_rd_ok,
    bk_wr_ok,
    bk_prea_ok,
    bk_refab_ok,
    bk_mrs_ok,
    bk_sre_ok,
    bk_srx_ok,
    bk_in_sr
);

  `include "rsd_defs.vh"

  input wire clk;
  input wire rst_n;

  // TIMINGS IN SLOTS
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
  input wire [RSD_TIMER_W-1:0] cfg_t_xs;
  input wire [RSD_TIMER_W-1:0] cfg_t_ckesr;
  input wire [RSD_TIMER_W-1:0] cfg_t_mrd;

  // COMMANDS ON THE PHY PORT THIS CLOCK
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;
  input wire [ROW_W-1:0] sc_row_row;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_write;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;

  // BANK STATE AFTER THIS CLOCK
  output wire [NUM_BANKS-1:0] bk_open;
  output wire [NUM_BANKS*ROW_W-1:0] bk_row;

  // LEGALITY FOR THE NEXT CLOCK
  output wire [NUM_BANKS-1:0] bk_act_ok;
  output wire [NUM_BANKS-1:0] bk_idle;  // closed, and its own timers allow an ACT
  output wire [NUM_BANKS-1:0] bk_pre_ok;
  output wire [NUM_BANKS-1:0] bk_refpb_ok;
  output wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_rd_ok;  // [slot*NUM_BANKS+bank]
  output wire [RSD_NUM_SLOTS*NUM_BANKS-1:0] bk_wr_ok;
  output wire bk_prea_ok;
  output wire bk_refab_ok;
  output wire bk_mrs_ok;
  output wire bk_sre_ok;
  output wire bk_srx_ok;
  output wire bk_in_sr;

  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer BG_COUNT = 1 << RSD_BG_W;
  localparam integer BG_LSB = RSD_BA_W;  // bank index is {sid, bg, ba}
  localparam integer FAW_ACTS = 4;
  localparam [RSD_TIMER_W-1:0] SLOTS_PER_CLOCK = 2;
  localparam integer ACT_W = RSD_TIMER_W + 1;  // sums of two limits before the next ACT
  localparam [ACT_W-1:0] ACT_SLOTS_PER_CLOCK = 2;
  // A bank reopens no sooner than six slots after the command that closed it,
  // whatever tRP holds, because the scheduler's row-hit bits can be three
  // clocks old and must never see another row of an open bank.
  localparam [ACT_W-1:0] REOPEN_SLOTS = 6;

  // Slots still to wait, counted from slot 0 of the next clock, after a
  // command in the given slot of this clock.
  function automatic [RSD_TIMER_W-1:0] slots_left;
    input [RSD_TIMER_W-1:0] t_slots;
    input command_slot;
    reg [RSD_TIMER_W:0] sum;
    begin
      sum = {1'b0, t_slots} + {{RSD_TIMER_W{1'b0}}, command_slot};
      // Modulo arithmetic gives the right count even when the sum carries.
      slots_left = (sum > {1'b0, SLOTS_PER_CLOCK}) ? sum[RSD_TIMER_W-1:0] - SLOTS_PER_CLOCK :
          {RSD_TIMER_W{1'b0}};
    end
  endfunction

  // The same for a sum of two limits.
  function automatic [ACT_W-1:0] act_slots_left;
    input [ACT_W-1:0] t_slots;
    input command_slot;
    reg [ACT_W:0] sum;
    begin
      sum = {1'b0, t_slots} + {{ACT_W{1'b0}}, command_slot};
      act_slots_left = (sum > {1'b0, ACT_SLOTS_PER_CLOCK}) ?
          sum[ACT_W-1:0] - ACT_SLOTS_PER_CLOCK : {ACT_W{1'b0}};
    end
  endfunction

  // The same command still blocks the given slot of the next clock.
  function automatic blocks;
    input [RSD_TIMER_W-1:0] t_slots;
    input command_slot;
    input ready_slot;
    begin
      blocks = ({1'b0, t_slots} + {{RSD_TIMER_W{1'b0}}, command_slot}) >
          ({1'b0, SLOTS_PER_CLOCK} + {{RSD_TIMER_W{1'b0}}, ready_slot});
    end
  endfunction

  // The same for a sum, checked against slot 0 of the next clock.
  function automatic act_blocks;
    input [ACT_W-1:0] t_slots;
    input command_slot;
    begin
      act_blocks = ({1'b0, t_slots} + {{ACT_W{1'b0}}, command_slot}) > {1'b0, ACT_SLOTS_PER_CLOCK};
    end
  endfunction

  // ROW SLOT DECODE
  wire row_act;
  wire row_pre;
  wire row_prea;
  wire row_refpb;
  wire row_refab;
  wire row_mrs;
  wire row_sre;
  wire row_srx;
  wire [RSD_BG_W-1:0] row_bg;
  wire [BG_COUNT-1:0] row_bg_hit;
  wire [NUM_BANKS-1:0] row_bank_hit;

  assign row_act = sc_row_valid & (sc_row_cmd == RSD_CMD_ACT);
  assign row_pre = sc_row_valid & (sc_row_cmd == RSD_CMD_PRE);
  assign row_prea = sc_row_valid & (sc_row_cmd == RSD_CMD_PREA);
  assign row_refpb = sc_row_valid & (sc_row_cmd == RSD_CMD_REFPB);
  assign row_refab = sc_row_valid & (sc_row_cmd == RSD_CMD_REFAB);
  assign row_mrs = sc_row_valid & (sc_row_cmd == RSD_CMD_MRS);
  assign row_sre = sc_row_valid & (sc_row_cmd == RSD_CMD_SRE);
  assign row_srx = sc_row_valid & (sc_row_cmd == RSD_CMD_SRX);
  assign row_bg = sc_row_bank[BG_LSB+:RSD_BG_W];

  genvar s;
  genvar g;
  genvar b;
  generate
    for (g = 0; g < BG_COUNT; g = g + 1) begin : g_row_bg
      assign row_bg_hit[g] = row_bg == g;
    end

    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_row_bank
      localparam [RSD_BANK_W-1:0] BANK = b;

      assign row_bank_hit[b] = sc_row_bank == BANK;
    end
  endgenerate

  // COLUMN SLOT DECODE
  // The bank and group fields are decoded once here. The flags below are
  // then a few AND/OR gates over the decode and registered terms.
  wire [SLOTS-1:0] col_rd;
  wire [SLOTS-1:0] col_wr;
  wire [SLOTS*BG_COUNT-1:0] col_bg_hit;  // [slot*BG_COUNT+group], valid commands only
  wire [SLOTS*NUM_BANKS-1:0] col_bank_hit;  // [slot*NUM_BANKS+bank], valid commands only

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign col_rd[s] = sc_col_valid[s] & ~sc_col_write[s];
      assign col_wr[s] = sc_col_valid[s] & sc_col_write[s];

      for (g = 0; g < BG_COUNT; g = g + 1) begin : g_slot_bg
        assign col_bg_hit[s*BG_COUNT+g] = sc_col_valid[s] &
            (sc_col_bank[s*RSD_BANK_W+BG_LSB+:RSD_BG_W] == g);
      end

      for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_slot_bank
        localparam [RSD_BANK_W-1:0] BANK = b;

        assign col_bank_hit[s*NUM_BANKS+b] = sc_col_valid[s] &
            (sc_col_bank[s*RSD_BANK_W+:RSD_BANK_W] == BANK);
      end
    end
  endgenerate

  // LIMIT REGISTERS
  // Every load value and every hold bit is a function of the timing
  // registers alone, and those are locked from INIT_START, so they are
  // registered here and no adder or compare sits behind the command decode.
  // They reset to the longest count, which is never early, and take their
  // values in the first clock after reset.
  //
  // An auto-precharge starts at the later of ACT + tRAS and the column's own
  // limit, and the next ACT waits tRP after that, so each path to the next
  // ACT is a sum of two limits. The sums are one bit wider than a limit, so
  // none of them saturates, and tRC joins the ACT path because every limit
  // holds on its own.
  wire [ACT_W-1:0] ras_act_sum;
  wire [ACT_W-1:0] rd_act_sum;
  wire [ACT_W-1:0] wr_act_sum;
  wire [ACT_W-1:0] act_act_limit;
  wire [ACT_W-1:0] pre_act_limit;
  wire [ACT_W-1:0] rd_act_limit;
  wire [ACT_W-1:0] wr_act_limit;

  assign ras_act_sum = {1'b0, cfg_t_ras} + {1'b0, cfg_t_rp};
  assign rd_act_sum = {1'b0, cfg_t_rtp} + {1'b0, cfg_t_rp};
  assign wr_act_sum = {1'b0, cfg_t_wr2pre} + {1'b0, cfg_t_rp};
  assign act_act_limit = (ras_act_sum > {1'b0, cfg_t_rc}) ? ras_act_sum : {1'b0, cfg_t_rc};
  assign pre_act_limit = ({1'b0, cfg_t_rp} > REOPEN_SLOTS) ? {1'b0, cfg_t_rp} : REOPEN_SLOTS;
  assign rd_act_limit = (rd_act_sum > REOPEN_SLOTS) ? rd_act_sum : REOPEN_SLOTS;
  assign wr_act_limit = (wr_act_sum > REOPEN_SLOTS) ? wr_act_sum : REOPEN_SLOTS;

  // Row slot, ready at slot 0 unless a width says otherwise
  wire [ACT_W-1:0] act_act_slots;
  wire act_act_block;
  wire [ACT_W-1:0] pre_act_slots;
  wire pre_act_block;
  wire [RSD_TIMER_W-1:0] ras_slots;
  wire ras_block;
  wire [RSD_TIMER_W-1:0] rcd_slots;
  wire [SLOTS-1:0] rcd_block;  // [ready slot]
  wire [RSD_TIMER_W-1:0] rfcpb_slots;
  wire rfcpb_block;
  wire [RSD_TIMER_W-1:0] rfcab_slots;
  wire [SLOTS-1:0] rfcab_block;
  wire [RSD_TIMER_W-1:0] mrd_slots;
  wire [SLOTS-1:0] mrd_block;
  wire [RSD_TIMER_W-1:0] xs_slots;
  wire [SLOTS-1:0] xs_block;
  wire [RSD_TIMER_W-1:0] ckesr_slots;
  wire ckesr_block;
  wire [RSD_TIMER_W-1:0] rrds_slots;
  wire rrds_block;
  wire [RSD_TIMER_W-1:0] rrdl_slots;
  wire rrdl_block;
  wire [RSD_TIMER_W-1:0] rrefd_slots;
  wire rrefd_block;
  wire [RSD_TIMER_W-1:0] faw_slots;

  // Column slots, [command slot] and [command slot * SLOTS + ready slot]
  wire [SLOTS*RSD_TIMER_W-1:0] rtp_slots;
  wire [SLOTS-1:0] rtp_block;
  wire [SLOTS*RSD_TIMER_W-1:0] wrpre_slots;
  wire [SLOTS-1:0] wrpre_block;
  wire [SLOTS*ACT_W-1:0] rd_act_slots;
  wire [SLOTS-1:0] rd_act_block;
  wire [SLOTS*ACT_W-1:0] wr_act_slots;
  wire [SLOTS-1:0] wr_act_block;
  wire [SLOTS*RSD_TIMER_W-1:0] ccdl_slots;
  wire [SLOTS*SLOTS-1:0] ccdl_block;
  wire [SLOTS*RSD_TIMER_W-1:0] wtrl_slots;
  wire [SLOTS*SLOTS-1:0] wtrl_block;
  wire [SLOTS*RSD_TIMER_W-1:0] wtrs_slots;
  wire [SLOTS*SLOTS-1:0] wtrs_block;
  wire [SLOTS*RSD_TIMER_W-1:0] rtw_slots;
  wire [SLOTS*SLOTS-1:0] rtw_block;

  localparam integer ROW_LIMIT_W = 2 * (ACT_W + 1) + 6 * (RSD_TIMER_W + 1) + 4 * (RSD_TIMER_W + SLOTS) +
      RSD_TIMER_W;
  localparam integer COL_LIMIT_W = SLOTS * (4 * (RSD_TIMER_W + SLOTS) + 2 * (RSD_TIMER_W + 1) +
      2 * (ACT_W + 1));
  localparam integer LIMIT_W = ROW_LIMIT_W + COL_LIMIT_W;

  wire [ROW_LIMIT_W-1:0] row_limit_next;
  wire [COL_LIMIT_W-1:0] col_limit_next;
  wire [LIMIT_W-1:0] limit_next;
  reg [LIMIT_W-1:0] limit_q;

  assign row_limit_next = {
    act_slots_left(act_act_limit, 1'b0),
    act_blocks(act_act_limit, 1'b0),
    act_slots_left(pre_act_limit, 1'b0),
    act_blocks(pre_act_limit, 1'b0),
    slots_left(cfg_t_ras, 1'b0),
    blocks(cfg_t_ras, 1'b0, 1'b0),
    slots_left(cfg_t_rcd, 1'b0),
    blocks(cfg_t_rcd, 1'b0, 1'b1),
    blocks(cfg_t_rcd, 1'b0, 1'b0),
    slots_left(cfg_t_rfcpb, 1'b0),
    blocks(cfg_t_rfcpb, 1'b0, 1'b0),
    slots_left(cfg_t_rfcab, 1'b0),
    blocks(cfg_t_rfcab, 1'b0, 1'b1),
    blocks(cfg_t_rfcab, 1'b0, 1'b0),
    slots_left(cfg_t_mrd, 1'b0),
    blocks(cfg_t_mrd, 1'b0, 1'b1),
    blocks(cfg_t_mrd, 1'b0, 1'b0),
    slots_left(cfg_t_xs, 1'b0),
    blocks(cfg_t_xs, 1'b0, 1'b1),
    blocks(cfg_t_xs, 1'b0, 1'b0),
    slots_left(cfg_t_ckesr, 1'b0),
    blocks(cfg_t_ckesr, 1'b0, 1'b0),
    slots_left(cfg_t_rrds, 1'b0),
    blocks(cfg_t_rrds, 1'b0, 1'b0),
    slots_left(cfg_t_rrdl, 1'b0),
    blocks(cfg_t_rrdl, 1'b0, 1'b0),
    slots_left(cfg_t_rrefd, 1'b0),
    blocks(cfg_t_rrefd, 1'b0, 1'b0),
    slots_left(cfg_t_faw, 1'b0)
  };

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_col_limit
      localparam integer BASE = s * COL_LIMIT_W / SLOTS;

      assign col_limit_next[BASE+:COL_LIMIT_W/SLOTS] = {
        slots_left(cfg_t_rtp, s[0]),
        blocks(cfg_t_rtp, s[0], 1'b0),
        slots_left(cfg_t_wr2pre, s[0]),
        blocks(cfg_t_wr2pre, s[0], 1'b0),
        act_slots_left(rd_act_limit, s[0]),
        act_blocks(rd_act_limit, s[0]),
        act_slots_left(wr_act_limit, s[0]),
        act_blocks(wr_act_limit, s[0]),
        slots_left(cfg_t_ccdl, s[0]),
        blocks(cfg_t_ccdl, s[0], 1'b1),
        blocks(cfg_t_ccdl, s[0], 1'b0),
        slots_left(cfg_t_wr2rdl, s[0]),
        blocks(cfg_t_wr2rdl, s[0], 1'b1),
        blocks(cfg_t_wr2rdl, s[0], 1'b0),
        slots_left(cfg_t_wr2rds, s[0]),
        blocks(cfg_t_wr2rds, s[0], 1'b1),
        blocks(cfg_t_wr2rds, s[0], 1'b0),
        slots_left(cfg_t_rd2wr, s[0]),
        blocks(cfg_t_rd2wr, s[0], 1'b1),
        blocks(cfg_t_rd2wr, s[0], 1'b0)
      };

      assign {
        rtp_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        rtp_block[s],
        wrpre_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        wrpre_block[s],
        rd_act_slots[s*ACT_W+:ACT_W],
        rd_act_block[s],
        wr_act_slots[s*ACT_W+:ACT_W],
        wr_act_block[s],
        ccdl_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        ccdl_block[s*SLOTS+:SLOTS],
        wtrl_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        wtrl_block[s*SLOTS+:SLOTS],
        wtrs_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        wtrs_block[s*SLOTS+:SLOTS],
        rtw_slots[s*RSD_TIMER_W+:RSD_TIMER_W],
        rtw_block[s*SLOTS+:SLOTS]
      } = limit_q[ROW_LIMIT_W+BASE+:COL_LIMIT_W/SLOTS];
    end
  endgenerate

  assign limit_next = {col_limit_next, row_limit_next};

  assign {
    act_act_slots,
    act_act_block,
    pre_act_slots,
    pre_act_block,
    ras_slots,
    ras_block,
    rcd_slots,
    rcd_block,
    rfcpb_slots,
    rfcpb_block,
    rfcab_slots,
    rfcab_block,
    mrd_slots,
    mrd_block,
    xs_slots,
    xs_block,
    ckesr_slots,
    ckesr_block,
    rrds_slots,
    rrds_block,
    rrdl_slots,
    rrdl_block,
    rrefd_slots,
    rrefd_block,
    faw_slots
  } = limit_q[ROW_LIMIT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {LIMIT_W{1'b1}};
    end else begin
      limit_q <= limit_next;
    end
  end

  // COLUMN LOADS PER SLOT
  // The direction picks the limit of each slot before the bank decode, and
  // a later slot never holds a timer for less than an earlier one, so two
  // loads in one clock can be ORed.
  wire [SLOTS*RSD_TIMER_W-1:0] col_pre_slots;
  wire [SLOTS-1:0] col_pre_block;
  wire [SLOTS*ACT_W-1:0] col_act_slots;
  wire [SLOTS-1:0] col_act_block;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_col_load
      assign col_pre_slots[s*RSD_TIMER_W+:RSD_TIMER_W] = sc_col_write[s] ?
          wrpre_slots[s*RSD_TIMER_W+:RSD_TIMER_W] : rtp_slots[s*RSD_TIMER_W+:RSD_TIMER_W];
      assign col_pre_block[s] = sc_col_write[s] ? wrpre_block[s] : rtp_block[s];
      assign col_act_slots[s*ACT_W+:ACT_W] = sc_col_write[s] ? wr_act_slots[s*ACT_W+:ACT_W] :
          rd_act_slots[s*ACT_W+:ACT_W];
      assign col_act_block[s] = sc_col_write[s] ? wr_act_block[s] : rd_act_block[s];
    end
  endgenerate

  // SELF-REFRESH STATE
  reg  in_sr_q;
  wire in_sr_next;

  assign in_sr_next = (in_sr_q | row_sre) & ~row_srx;
  assign bk_in_sr   = in_sr_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sr_q <= 1'b0;
    end else begin
      in_sr_q <= in_sr_next;
    end
  end

  // CHANNEL TIMERS
  // Timer counts that feed no other timer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RSD_TIMER_W-1:0] block_count;
  wire [RSD_TIMER_W-1:0] rrds_count;
  wire [RSD_TIMER_W-1:0] rrefd_count;
  wire [RSD_TIMER_W-1:0] ckesr_count;
  wire [RSD_TIMER_W-1:0] rtw_count;
  wire [RSD_TIMER_W-1:0] wtrs_count;
  wire [BG_COUNT*RSD_TIMER_W-1:0] bg_col_count;
  wire [BG_COUNT*RSD_TIMER_W-1:0] bg_wtr_count;
  wire [BG_COUNT*RSD_TIMER_W-1:0] bg_rrd_count;
  wire [SLOTS-1:0] block_ready_aged;
  wire ckesr_ready_aged;
  wire rrds_ready_aged;
  wire rrefd_ready_aged;
  wire [SLOTS-1:0] rtw_ready_aged;
  wire [SLOTS-1:0] wtrs_ready_aged;
  wire [BG_COUNT*SLOTS-1:0] bg_col_ready_aged;
  wire [BG_COUNT*SLOTS-1:0] bg_wtr_ready_aged;
  wire [BG_COUNT-1:0] bg_rrd_ready_aged;
  /* verilator lint_on UNUSEDSIGNAL */

  // One timer holds every command back after REFab, MRS and SRX.
  wire block_load_valid;
  wire [RSD_TIMER_W-1:0] block_load_slots;
  wire [SLOTS-1:0] block_load_hold;
  wire [SLOTS-1:0] block_ready;
  wire [SLOTS-1:0] channel_col_ready;
  wire channel_row_ready;

  assign block_load_valid = row_refab | row_mrs | row_srx;
  assign block_load_slots = row_refab ? rfcab_slots : row_mrs ? mrd_slots : xs_slots;
  assign block_load_hold = ({SLOTS{row_refab}} & rfcab_block) | ({SLOTS{row_mrs}} & mrd_block) |
      ({SLOTS{row_srx}} & xs_block);

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(SLOTS)
  ) u_block_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(block_load_valid),
      .load_slots(block_load_slots),
      .load_hold(block_load_hold),
      .count_next(block_count),
      .ready_aged(block_ready_aged),
      .ready(block_ready)
  );

  assign channel_row_ready = block_ready[0] & ~in_sr_next;
  assign channel_col_ready = block_ready & {SLOTS{~in_sr_next}};

  // tCKESR before SRX
  wire ckesr_ready;

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(1)
  ) u_ckesr_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(row_sre),
      .load_slots(ckesr_slots),
      .load_hold(row_sre & ckesr_block),
      .count_next(ckesr_count),
      .ready_aged(ckesr_ready_aged),
      .ready(ckesr_ready)
  );

  // tRRDS between any two ACTs
  wire rrds_ready;

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(1)
  ) u_rrds_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(row_act),
      .load_slots(rrds_slots),
      .load_hold(row_act & rrds_block),
      .count_next(rrds_count),
      .ready_aged(rrds_ready_aged),
      .ready(rrds_ready)
  );

  // tRREFD from a REFpb to an ACT or REFpb of another bank
  wire rrefd_ready;
  reg [NUM_BANKS-1:0] refpb_last_q;  // bank of the last REFpb
  wire [NUM_BANKS-1:0] refpb_last;

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(1)
  ) u_rrefd_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(row_refpb),
      .load_slots(rrefd_slots),
      .load_hold(row_refpb & rrefd_block),
      .count_next(rrefd_count),
      .ready_aged(rrefd_ready_aged),
      .ready(rrefd_ready)
  );

  assign refpb_last = row_refpb ? row_bank_hit : refpb_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refpb_last_q <= {NUM_BANKS{1'b0}};
    end else begin
      refpb_last_q <= refpb_last;
    end
  end

  // READ TO WRITE AND SHORT WRITE TO READ
  // With two reads or two writes in one clock the slot-1 command sets the
  // later limit.
  wire rtw_load_slot;
  wire wtrs_load_slot;
  wire [SLOTS-1:0] rtw_hold;
  wire [SLOTS-1:0] wtrs_hold;
  wire [SLOTS-1:0] rtw_ready;
  wire [SLOTS-1:0] wtrs_ready;

  assign rtw_load_slot = col_rd[1];
  assign wtrs_load_slot = col_wr[1];
  assign rtw_hold = ({SLOTS{col_rd[0]}} & rtw_block[0+:SLOTS]) |
      ({SLOTS{col_rd[1]}} & rtw_block[SLOTS+:SLOTS]);
  assign wtrs_hold = ({SLOTS{col_wr[0]}} & wtrs_block[0+:SLOTS]) |
      ({SLOTS{col_wr[1]}} & wtrs_block[SLOTS+:SLOTS]);

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(SLOTS)
  ) u_rtw_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(|col_rd),
      .load_slots(rtw_slots[rtw_load_slot*RSD_TIMER_W+:RSD_TIMER_W]),
      .load_hold(rtw_hold),
      .count_next(rtw_count),
      .ready_aged(rtw_ready_aged),
      .ready(rtw_ready)
  );

  rsd_bank_timer #(
      .TIMER_W(RSD_TIMER_W),
      .READY_SLOTS(SLOTS)
  ) u_wtrs_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(|col_wr),
      .load_slots(wtrs_slots[wtrs_load_slot*RSD_TIMER_W+:RSD_TIMER_W]),
      .load_hold(wtrs_hold),
      .count_next(wtrs_count),
      .ready_aged(wtrs_ready_aged),
      .ready(wtrs_ready)
  );

  // FOUR-ACTIVATE WINDOW
  // Each stage holds the slots until one of the last four ACTs leaves the
  // window, newest first. A fifth ACT needs the oldest one gone.
  reg [RSD_TIMER_W-1:0] faw_q[0:FAW_ACTS-1];
  wire [RSD_TIMER_W-1:0] faw_aged[0:FAW_ACTS-1];
  wire faw_ready;

  genvar f;
  generate
    for (f = 0; f < FAW_ACTS; f = f + 1) begin : g_faw
      assign faw_aged[f] = (faw_q[f] > SLOTS_PER_CLOCK) ? faw_q[f] - SLOTS_PER_CLOCK :
          {RSD_TIMER_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          faw_q[f] <= {RSD_TIMER_W{1'b0}};
        end else if (row_act) begin
          faw_q[f] <= (f == 0) ? faw_slots : faw_aged[(f+FAW_ACTS-1)%FAW_ACTS];
        end else begin
          faw_q[f] <= faw_aged[f];
        end
      end
    end
  endgenerate

  assign faw_ready = row_act ? (faw_q[FAW_ACTS-2] <= SLOTS_PER_CLOCK) :
      (faw_q[FAW_ACTS-1] <= SLOTS_PER_CLOCK);

  // BANK-GROUP TIMERS
  // The bank group is the bg field alone, so banks of every SID share it.
  wire [BG_COUNT*SLOTS-1:0] bg_col_ready;
  wire [BG_COUNT*SLOTS-1:0] bg_wtr_ready;
  wire [BG_COUNT-1:0] bg_rrd_ready;

  generate
    for (g = 0; g < BG_COUNT; g = g + 1) begin : g_bg
      wire [SLOTS-1:0] col_hit;
      wire [SLOTS-1:0] wr_hit;
      wire col_slot;
      wire wr_slot;
      wire [SLOTS-1:0] col_hold;
      wire [SLOTS-1:0] wr_hold;

      for (s = 0; s < SLOTS; s = s + 1) begin : g_hit
        assign col_hit[s] = col_bg_hit[s*BG_COUNT+g];
        assign wr_hit[s]  = col_bg_hit[s*BG_COUNT+g] & sc_col_write[s];
      end

      assign col_slot = col_hit[1];
      assign wr_slot = wr_hit[1];
      assign col_hold = ({SLOTS{col_hit[0]}} & ccdl_block[0+:SLOTS]) |
          ({SLOTS{col_hit[1]}} & ccdl_block[SLOTS+:SLOTS]);
      assign wr_hold = ({SLOTS{wr_hit[0]}} & wtrl_block[0+:SLOTS]) |
          ({SLOTS{wr_hit[1]}} & wtrl_block[SLOTS+:SLOTS]);

      rsd_bank_timer #(
          .TIMER_W(RSD_TIMER_W),
          .READY_SLOTS(SLOTS)
      ) u_col_timer (
          .clk(clk),
          .rst_n(rst_n),
          .load_valid(|col_hit),
          .load_slots(ccdl_slots[col_slot*RSD_TIMER_W+:RSD_TIMER_W]),
          .load_hold(col_hold),
          .count_next(bg_col_count[g*RSD_TIMER_W+:RSD_TIMER_W]),
          .ready_aged(bg_col_ready_aged[g*SLOTS+:SLOTS]),
          .ready(bg_col_ready[g*SLOTS+:SLOTS])
      );

      rsd_bank_timer #(
          .TIMER_W(RSD_TIMER_W),
          .READY_SLOTS(SLOTS)
      ) u_wtr_timer (
          .clk(clk),
          .rst_n(rst_n),
          .load_valid(|wr_hit),
          .load_slots(wtrl_slots[wr_slot*RSD_TIMER_W+:RSD_TIMER_W]),
          .load_hold(wr_hold),
          .count_next(bg_wtr_count[g*RSD_TIMER_W+:RSD_TIMER_W]),
          .ready_aged(bg_wtr_ready_aged[g*SLOTS+:SLOTS]),
          .ready(bg_wtr_ready[g*SLOTS+:SLOTS])
      );

      rsd_bank_timer #(
          .TIMER_W(RSD_TIMER_W),
          .READY_SLOTS(1)
      ) u_rrd_timer (
          .clk(clk),
          .rst_n(rst_n),
          .load_valid(row_act & row_bg_hit[g]),
          .load_slots(rrdl_slots),
          .load_hold(row_act & row_bg_hit[g] & rrdl_block),
          .count_next(bg_rrd_count[g*RSD_TIMER_W+:RSD_TIMER_W]),
          .ready_aged(bg_rrd_ready_aged[g]),
          .ready(bg_rrd_ready[g])
      );
    end
  endgenerate

  // BANKS
  wire [NUM_BANKS-1:0] bank_act_ready;
  wire [NUM_BANKS-1:0] bank_pre_ready;
  wire [NUM_BANKS-1:0] bank_idle;
  wire [NUM_BANKS-1:0] bank_idle_aged;
  wire [NUM_BANKS-1:0] bank_pre_ready_aged;
  wire [NUM_BANKS-1:0] bank_refresh_aged;
  wire [NUM_BANKS-1:0] bank_unknown;
  wire act_channel_ready;
  wire [SLOTS-1:0] rd_channel_ready;
  wire [SLOTS-1:0] wr_channel_ready;

  assign act_channel_ready = channel_row_ready & rrds_ready & faw_ready;
  assign bk_idle = bank_idle;
  assign rd_channel_ready = channel_col_ready & wtrs_ready;
  assign wr_channel_ready = channel_col_ready & rtw_ready;

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam integer BG = (b >> BG_LSB) % BG_COUNT;

      wire row_hit;
      wire [SLOTS-1:0] col_hit;
      wire [SLOTS-1:0] col_ready;

      assign row_hit = row_bank_hit[b];

      for (s = 0; s < SLOTS; s = s + 1) begin : g_hit
        assign col_hit[s] = col_bank_hit[s*NUM_BANKS+b];
      end

      rsd_bank_entry #(
          .ROW_W  (ROW_W),
          .TIMER_W(RSD_TIMER_W),
          .ACT_W  (ACT_W)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .cmd_act(row_act & row_hit),
          .cmd_pre(row_pre & row_hit),
          .cmd_prea(row_prea),
          .cmd_refpb(row_refpb & row_hit),
          .cmd_col(col_hit),
          .cmd_col_ap(sc_col_ap),
          .cmd_row(sc_row_row),
          .act_act_slots(act_act_slots),
          .act_act_block(act_act_block),
          .ras_slots(ras_slots),
          .ras_block(ras_block),
          .rcd_slots(rcd_slots),
          .rcd_block(rcd_block),
          .pre_act_slots(pre_act_slots),
          .pre_act_block(pre_act_block),
          .rfcpb_slots(rfcpb_slots),
          .rfcpb_block(rfcpb_block),
          .col_pre_slots(col_pre_slots),
          .col_pre_block(col_pre_block),
          .col_act_slots(col_act_slots),
          .col_act_block(col_act_block),
          .open_next(bk_open[b]),
          .row_next(bk_row[b*ROW_W+:ROW_W]),
          .act_ready(bank_act_ready[b]),
          .pre_ready(bank_pre_ready[b]),
          .col_ready(col_ready),
          .idle_aged(bank_idle_aged[b]),
          .pre_ready_aged(bank_pre_ready_aged[b]),
          .refresh_aged(bank_refresh_aged[b]),
          .unknown(bank_unknown[b])
      );

      // FLAGS
      assign bank_idle[b] = ~bk_open[b] & bank_act_ready[b];
      assign bk_act_ok[b] = bank_idle[b] & act_channel_ready & bg_rrd_ready[BG] &
          (rrefd_ready | refpb_last[b]);
      assign bk_refpb_ok[b] = bank_idle[b] & channel_row_ready & (rrefd_ready | refpb_last[b]);
      assign bk_pre_ok[b] = bk_open[b] & bank_pre_ready[b] & channel_row_ready;

      for (s = 0; s < SLOTS; s = s + 1) begin : g_col_ok
        assign bk_rd_ok[s*NUM_BANKS+b] = bk_open[b] & col_ready[s] & rd_channel_ready[s] &
            bg_col_ready[BG*SLOTS+s] & bg_wtr_ready[BG*SLOTS+s];
        assign bk_wr_ok[s*NUM_BANKS+b] = bk_open[b] & col_ready[s] & wr_channel_ready[s] &
            bg_col_ready[BG*SLOTS+s];
      end
    end
  endgenerate

  // ALL-BANK COMMANDS
  // These reduce over every bank, so they take the registered state of the
  // banks and remove what a command of this clock changes, with no bank
  // decode in front of the reduction. A bank that a command closes is held
  // by the reopen floor, so it is never idle in the next clock.
  localparam [RSD_BANK_W:0] BANK_LIMIT = NUM_BANKS[RSD_BANK_W:0];

  wire row_in_range;
  wire [SLOTS-1:0] col_in_range;
  wire all_idle;
  wire all_pre_ready;
  wire no_refresh;

  assign row_in_range = {1'b0, sc_row_bank} < BANK_LIMIT;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_col_range
      assign col_in_range[s] = {1'b0, sc_col_bank[s*RSD_BANK_W+:RSD_BANK_W]} < BANK_LIMIT;
    end
  endgenerate

  assign all_idle = (&bank_idle_aged) & ~(row_act & row_in_range) &
      ~(row_pre & row_in_range & pre_act_block) & ~(row_prea & (|bank_unknown) & pre_act_block) &
      ~(row_refpb & row_in_range & rfcpb_block) &
      ~(|(sc_col_valid & col_in_range & col_act_block));
  assign all_pre_ready = (&bank_pre_ready_aged) & ~(row_act & row_in_range & ras_block) &
      ~(|(sc_col_valid & col_in_range & col_pre_block));

  // A bank that is still refreshing takes no command in this clock, so only
  // a new REFpb can start another refresh.
  assign no_refresh = ~(|bank_refresh_aged) & ~(row_refpb & row_in_range & rfcpb_block);

  // PREA also waits for pending auto-precharges and running per-bank
  // refreshes, because it would cut either short.
  assign bk_prea_ok = channel_row_ready & all_pre_ready & no_refresh;
  assign bk_refab_ok = channel_row_ready & all_idle;
  assign bk_mrs_ok = channel_row_ready & all_idle;
  assign bk_sre_ok = channel_row_ready & all_idle;
  assign bk_srx_ok = in_sr_next & block_ready[0] & ckesr_ready;

endmodule
