`timescale 1ps / 1ps

package rsd_dev_pkg;

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer BANK_SLOTS = 1 << RSD_BANK_W;  // indexed by {sid, bg, ba}
  localparam integer NUM_GROUPS = 1 << RSD_BG_W;
  localparam longint NEVER = -64'sd1_000_000_000_000;  // far before time zero
  localparam integer DEBT_LIMIT = 8;
  localparam integer DEBT_RESET = 6;  // forced level, where the controller starts after reset
  localparam integer DEBT_PULL_IN = -7;  // lowest debt a REFpb may leave
  localparam integer NO_KEY = -1;

  // TIMING REGISTERS
  // Indices follow the register order, so a test can hand over what it wrote.
  localparam integer T_RCD = 0;
  localparam integer T_RP = 1;
  localparam integer T_RAS = 2;
  localparam integer T_RC = 3;
  localparam integer T_RRDS = 4;
  localparam integer T_RRDL = 5;
  localparam integer T_FAW = 6;
  localparam integer T_CCDL = 7;
  localparam integer T_RTP = 8;
  localparam integer T_RD2WR = 9;
  localparam integer T_WR2RDS = 10;
  localparam integer T_WR2RDL = 11;
  localparam integer T_WR2PRE = 12;
  localparam integer T_RFCPB = 13;
  localparam integer T_RFCAB = 14;
  localparam integer T_RREFD = 15;
  localparam integer T_XS = 16;
  localparam integer T_CKESR = 17;
  localparam integer T_MRD = 18;
  localparam integer T_REFI = 19;
  localparam integer NUM_TIMINGS = 20;

  localparam longint DEFAULT_PS[NUM_TIMINGS] = '{
      RSD_TRCD_PS,
      RSD_TRP_PS,
      RSD_TRAS_PS,
      RSD_TRC_PS,
      RSD_TRRDS_PS,
      RSD_TRRDL_PS,
      RSD_TFAW_PS,
      RSD_TCCDL_PS,
      RSD_TRTP_PS,
      RSD_TRD2WR_PS,
      RSD_TWR2RDS_PS,
      RSD_TWR2RDL_PS,
      RSD_TWR2PRE_PS,
      RSD_TRFCPB_PS,
      RSD_TRFCAB_PS,
      RSD_TRREFD_PS,
      RSD_TXS_PS,
      RSD_TCKESR_PS,
      RSD_TMRD_PS,
      RSD_TREFI_PS
  };

  typedef logic [RSD_COL_DATA_W-1:0] column_t;

  // The device is a class so that its checks compile once, because Verilator inlines module
  // functions at every call site.
  class rsd_device;

    int num_banks;
    int num_sids;
    int row_w;
    int pc;

    // BANK STATE
    bit bank_open[BANK_SLOTS];
    int unsigned open_row[BANK_SLOTS];
    longint act_time[BANK_SLOTS];
    longint pre_time[BANK_SLOTS];  // precharge start, later than now after an auto-precharge
    longint rd_time[BANK_SLOTS];
    longint wr_time[BANK_SLOTS];
    longint refresh_end[BANK_SLOTS];
    int debt[BANK_SLOTS];

    // GROUP AND CHANNEL STATE
    longint act_any;
    longint act_group[NUM_GROUPS];
    longint act_window[4];  // last four ACT times, oldest at act_head
    int act_head;
    longint col_any;
    longint col_group[NUM_GROUPS];
    longint rd_any;
    longint wr_any;
    longint wr_group[NUM_GROUPS];
    longint refpb_time;
    int refpb_bank;
    longint refab_time;
    longint mrs_time;
    longint sre_time;
    longint srx_time;
    bit in_self_refresh;
    logic [RSD_MR_VALUE_W-1:0] mode_reg[1 << RSD_MR_NUM_W];

    // Limits in ps, the include's values until a test hands over a programmed slot count
    longint limit_ps[NUM_TIMINGS];
    bit programmed[NUM_TIMINGS];

    // REFRESH TICK
    // Ticks fall in clocks. An interval ends with a tick in its last clock, and the next one starts in the
    // clock after it.
    longint interval_start;  // first clock of the interval under way
    longint next_tick;
    longint last_tick;
    bit refresh_running;  // the controller counts ticks from READY on
    int refresh_rate;
    int start_rate;  // rate at power-up, from +REFRESH_RATE
    bit refresh_check;

    // REFRESH ORDER AND SELF-REFRESH ENTRY
    // Each clock leaves its debts and bank states here, so that a REFpb can be compared with the state its
    // pick was made from. Both checks are switched on by the tests that rely on them.
    localparam integer HISTORY = 8;
    bit order_check;
    bit entry_check;
    longint history_clock;
    int debt_history[HISTORY][BANK_SLOTS];
    bit ready_history[HISTORY][BANK_SLOTS];  // closed and free to take a REFpb
    bit open_history[HISTORY][BANK_SLOTS];
    longint unsigned order_checked;

    // DATA
    column_t memory[int unsigned];

    // COUNTERS
    longint unsigned count_rd;
    longint unsigned count_wr;
    longint unsigned count_busy;
    longint unsigned count_act;
    longint unsigned count_pre;
    longint unsigned count_prea;
    longint unsigned count_ap;
    longint unsigned count_refpb;
    longint unsigned count_refab;
    longint unsigned count_mrs;
    longint unsigned count_sre;

    // Rule names of every violation, for the unit bench.
    string violations[$];

    function new(int banks, int row_width, int pc_index);
      num_banks = banks;
      row_w = row_width;
      num_sids = banks / 16;
      pc = pc_index;
      refresh_check = !$test$plusargs("NO_REFRESH_CHECK");
      order_check = 0;
      entry_check = 0;
      if (!refresh_check) rsd_tb_pkg::note(who(), "refresh check disabled");
      start_rate = 1;
      if ($value$plusargs("REFRESH_RATE=%d", start_rate)) begin
        if (start_rate != 1 && start_rate != 2 && start_rate != 4) begin
          rsd_tb_pkg::fail(who(), $sformatf("+REFRESH_RATE=%0d is not 1, 2 or 4", start_rate));
          start_rate = 1;
        end
      end
      power_up();
    endfunction

    // HELPERS
    function automatic string who();
      return $sformatf("dev PC%0d", pc);
    endfunction

    function automatic string bank_name(int bank);
      return $sformatf("SID%0d BG%0d BA%0d", bank >> 4, (bank >> 2) & 3, bank & 3);
    endfunction

    function automatic void flag(string rule, string text);
      violations.push_back(rule);
      rsd_tb_pkg::fail(who(), {rule, ": ", text});
    endfunction

    function automatic void need(longint now, longint since, longint limit, string rule,
                                 string what);
      if (since != NEVER && now - since < limit)
        flag(rule, $sformatf(
             "%s at %0d ps is %0d ps after its reference, needs %0d ps",
             what,
             now,
             now - since,
             limit
             ));
    endfunction

    function automatic bit bank_exists(int bank, string what);
      if ((bank >> 4) >= num_sids) begin
        flag("address", $sformatf(
             "%s to %s, which does not exist with %0d banks", what, bank_name(bank), num_banks));
        return 0;
      end
      return 1;
    endfunction

    function automatic longint later(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    // RESET OF THE MODEL
    // Clear everything as at power-up, including the memory image and the counters.
    function automatic void power_up();
      for (int b = 0; b < BANK_SLOTS; b++) begin
        bank_open[b] = 0;
        open_row[b] = 0;
        act_time[b] = NEVER;
        pre_time[b] = NEVER;
        rd_time[b] = NEVER;
        wr_time[b] = NEVER;
        refresh_end[b] = NEVER;
        debt[b] = DEBT_RESET;
      end
      act_any = NEVER;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        act_group[g] = NEVER;
        col_group[g] = NEVER;
        wr_group[g]  = NEVER;
      end
      for (int i = 0; i < 4; i++) act_window[i] = NEVER;
      act_head = 0;
      col_any = NEVER;
      rd_any = NEVER;
      wr_any = NEVER;
      refpb_time = NEVER;
      refpb_bank = -1;
      refab_time = NEVER;
      mrs_time = NEVER;
      sre_time = NEVER;
      srx_time = NEVER;
      in_self_refresh = 0;
      foreach (mode_reg[i]) mode_reg[i] = '0;
      default_timings();
      refresh_rate = start_rate;
      interval_start = 0;
      last_tick = NEVER;
      next_tick = tick_time(refresh_rate);
      refresh_running = 1;
      memory.delete();
      violations.delete();
      clear_counters();
      history_clock = -1;
      order_checked = 0;
    endfunction

    // PROGRAMMED TIMINGS
    function automatic void default_timings();
      for (int n = 0; n < NUM_TIMINGS; n++) begin
        limit_ps[n] = DEFAULT_PS[n];
        programmed[n] = 0;
      end
      next_tick = tick_time(refresh_rate);
    endfunction

    // A programmed register is checked at its slot count, whatever the other registers hold.
    function automatic void set_timing(int index, int slots);
      limit_ps[index] = longint'(slots) * RSD_SLOT_PS;
      programmed[index] = 1;
      if (index == T_REFI) next_tick = tick_time(refresh_rate);
    endfunction

    // The interval is tREFI in slots shifted right by the rate code plus one, in clocks.
    function automatic longint interval_clocks(int rate);
      int code = (rate == 4) ? 2 : (rate == 2) ? 1 : 0;
      return (limit_ps[T_REFI] / RSD_SLOT_PS) >> (code + 1);
    endfunction

    // An interval of zero ticks every clock.
    function automatic longint tick_time(int rate);
      longint clocks = interval_clocks(rate);
      if (clocks < 1) clocks = 1;
      return interval_start + (clocks - 1) * RSD_CLOCK_PS;
    endfunction

    // Start of the clock after the one that holds now. Clocks start at the rising edges, half a clock
    // after time zero.
    function automatic longint next_clock(longint now);
      return now - ((now - RSD_CLOCK_PS / 2) % RSD_CLOCK_PS) + RSD_CLOCK_PS;
    endfunction

    // REFRESH START AND STOP
    // The controller owes no refresh from its reset until READY. At READY it assumes the forced
    // debt on every bank, so the debt is raised to that level but never lowered, which keeps a real
    // shortfall visible.
    function automatic void stop_refresh();
      refresh_running = 0;
    endfunction

    function automatic void start_refresh(longint now);
      for (int b = 0; b < BANK_SLOTS; b++) if (debt[b] < DEBT_RESET) debt[b] = DEBT_RESET;
      interval_start = now;
      next_tick = tick_time(refresh_rate);
      refresh_running = 1;
    endfunction

    // REFRESH DEBT
    // A rate change applies to the interval under way. The controller takes the temperature of the previous
    // clock, so a change made at now first counts in the next clock. An interval that has already run past
    // the new length ends with one tick in that clock. A change without a time applies at once.
    function automatic void set_refresh_rate(int rate, longint now = -1);
      longint first_clock;
      if (rate != 1 && rate != 2 && rate != 4) begin
        rsd_tb_pkg::fail(who(), $sformatf("refresh rate %0d is not 1, 2 or 4", rate));
        return;
      end
      if (now < 0) begin
        refresh_rate = rate;
        next_tick = tick_time(rate);
        return;
      end
      first_clock = next_clock(now);
      advance(first_clock - 1);
      refresh_rate = rate;
      next_tick = later(tick_time(rate), first_clock);
    endfunction

    function automatic longint clocks_to_tick(longint now);
      return (next_tick - now) / RSD_CLOCK_PS;
    endfunction

    function automatic longint interval_run(longint now);
      return (now - interval_start) / RSD_CLOCK_PS;
    endfunction

    function automatic void set_refresh_check(bit enable);
      refresh_check = enable;
      if (!enable) rsd_tb_pkg::note(who(), "refresh check disabled");
    endfunction

    function automatic void check_debt(int bank);
      if (refresh_check && (debt[bank] > DEBT_LIMIT || debt[bank] < -DEBT_LIMIT))
        flag("refresh debt", $sformatf("%s has debt %0d", bank_name(bank), debt[bank]));
    endfunction

    function automatic void advance(longint now);
      if (!refresh_running) return;
      while (next_tick <= now) begin
        if (!in_self_refresh) begin
          for (int b = 0; b < num_banks; b++) begin
            debt[b]++;
            check_debt(b);
          end
        end
        last_tick = next_tick;
        interval_start = next_tick + RSD_CLOCK_PS;
        next_tick = tick_time(refresh_rate);
      end
    endfunction

    // A test that let refresh fall behind on purpose resets the block, and the device then owes what the
    // controller assumes after a reset.
    function automatic void restart_debt();
      for (int b = 0; b < BANK_SLOTS; b++) debt[b] = DEBT_RESET;
    endfunction

    function automatic int bank_debt(int bank);
      return debt[bank];
    endfunction

    function automatic bit refresh_ready(longint now, int bank);
      if (bank_open[bank] || now < refresh_end[bank]) return 0;
      if (pre_time[bank] != NEVER && now - pre_time[bank] < limit_ps[T_RP]) return 0;
      if (act_time[bank] != NEVER && now - act_time[bank] < limit_ps[T_RC]) return 0;
      return 1;
    endfunction

    // Called once a clock, after the clock's commands.
    function automatic void end_clock(longint now);
      int slot;
      history_clock++;
      slot = int'(history_clock % HISTORY);
      for (int b = 0; b < num_banks; b++) begin
        debt_history[slot][b] = debt[b];
        ready_history[slot][b] = refresh_ready(now, b);
        open_history[slot][b] = bank_open[b];
      end
    endfunction

    // A REFpb in clock t was picked from the debts after clock t - 5 and the bank states of clock t - 4. A
    // bank that was ahead of it in that pick and stayed a candidate throughout must have been chosen first:
    // a closed bank that owes refresh, or an open bank at the forced level. Below the forced level an idle
    // owed bank goes ahead of a busy one, and whether a bank is idle cannot be seen at the port, so only
    // banks at the forced level are compared here. The rsd_ref unit bench checks the whole order.
    function automatic void check_refresh_order(int bank);
      int t4, t1, mine;
      if (!order_check || history_clock < 5) return;
      t4 = int'((history_clock - 4) % HISTORY);
      t1 = int'(history_clock % HISTORY);
      mine = debt_history[t4][bank];
      order_checked++;
      for (int b = 0; b < num_banks; b++) begin
        int other = debt_history[t4][b];
        bit ahead = other >= DEBT_RESET && (mine < DEBT_RESET || other > mine || (other == mine && b < bank));
        bit candidate = (other >= 1 && ready_history[t4][b] && ready_history[t1][b]) ||
            (other >= DEBT_RESET && open_history[t4][b] && open_history[t1][b]);
        if (b != bank && ahead && candidate)
          flag("refresh order", $sformatf(
               "REFpb %s at debt %0d while %s at debt %0d was %s",
               bank_name(bank),
               mine,
               bank_name(b),
               other,
               open_history[t4][b] ? "open and forced" : "closed and free"
               ));
      end
    endfunction

    // SHARED CHECKS
    function automatic void channel_checks(longint now, string what);
      if (in_self_refresh) flag("self-refresh", $sformatf("%s while in self-refresh", what));
      need(now, refab_time, limit_ps[T_RFCAB], "tRFCab", what);
      need(now, mrs_time, limit_ps[T_MRD], "tMRD", what);
      need(now, srx_time, limit_ps[T_XS], "tXS", what);
    endfunction

    function automatic void all_idle_checks(longint now, string what);
      for (int b = 0; b < num_banks; b++) begin
        if (bank_open[b]) flag("state", $sformatf("%s with %s open", what, bank_name(b)));
        need(now, pre_time[b], limit_ps[T_RP], "tRP", $sformatf("%s (%s)", what, bank_name(b)));
        if (now < refresh_end[b])
          flag("tRFCpb", $sformatf(
               "%s at %0d ps while %s refreshes until %0d ps",
               what,
               now,
               bank_name(
                   b
               ),
               refresh_end[b]
               ));
      end
    endfunction

    function automatic void close_bank(longint now, int bank, string what);
      need(now, act_time[bank], limit_ps[T_RAS], "tRAS", what);
      need(now, rd_time[bank], limit_ps[T_RTP], "tRTP", what);
      need(now, wr_time[bank], limit_ps[T_WR2PRE], "WR to PRE", what);
      bank_open[bank] = 0;
      pre_time[bank]  = now;
    endfunction

    // ROW COMMANDS
    function automatic void row_command(
        longint now, logic [RSD_ROW_CMD_W-1:0] cmd, logic [RSD_SID_W-1:0] sid,
        logic [RSD_BG_W-1:0] bg, logic [RSD_BA_W-1:0] ba, int row, logic [RSD_MR_NUM_W-1:0] mr,
        logic [RSD_MR_VALUE_W-1:0] value);
      int bank = {sid, bg, ba};
      string what;
      advance(now);
      case (cmd)
        RSD_CMD_ACT: begin
          what = $sformatf("ACT %s row %0d", bank_name(bank), row);
          channel_checks(now, what);
          if (!bank_exists(bank, what)) return;
          if (row >= (1 << row_w)) flag("address", {what, " beyond ROW_W"});
          if (bank_open[bank]) flag("state", {what, " to an open bank"});
          need(now, pre_time[bank], limit_ps[T_RP], "tRP", what);
          need(now, act_time[bank], limit_ps[T_RC], "tRC", what);
          if (now < refresh_end[bank]) flag("tRFCpb", {what, " during its refresh"});
          need(now, act_any, limit_ps[T_RRDS], "tRRDS", what);
          need(now, act_group[bg], limit_ps[T_RRDL], "tRRDL", what);
          need(now, act_window[act_head], limit_ps[T_FAW], "tFAW", what);
          if (refpb_bank != bank) need(now, refpb_time, limit_ps[T_RREFD], "tRREFD", what);
          bank_open[bank] = 1;
          open_row[bank] = row;
          act_time[bank] = now;
          act_any = now;
          act_group[bg] = now;
          act_window[act_head] = now;
          act_head = (act_head + 1) % 4;
          count_act++;
        end

        RSD_CMD_PRE: begin
          what = $sformatf("PRE %s", bank_name(bank));
          channel_checks(now, what);
          if (!bank_exists(bank, what)) return;
          if (now < refresh_end[bank]) flag("tRFCpb", {what, " during its refresh"});
          if (bank_open[bank]) close_bank(now, bank, what);
          count_pre++;
        end

        RSD_CMD_PREA: begin
          what = "PREA";
          channel_checks(now, what);
          for (int b = 0; b < num_banks; b++)
          if (bank_open[b]) close_bank(now, b, $sformatf("PREA (%s)", bank_name(b)));
          count_prea++;
        end

        RSD_CMD_REFPB: begin
          what = $sformatf("REFpb %s", bank_name(bank));
          channel_checks(now, what);
          if (!bank_exists(bank, what)) return;
          if (bank_open[bank]) flag("state", {what, " to an open bank"});
          need(now, pre_time[bank], limit_ps[T_RP], "tRP", what);
          if (now < refresh_end[bank]) flag("tRFCpb", {what, " during its refresh"});
          if (refpb_bank != bank) need(now, refpb_time, limit_ps[T_RREFD], "tRREFD", what);
          check_refresh_order(bank);
          refresh_end[bank] = now + limit_ps[T_RFCPB];
          refpb_time = now;
          refpb_bank = bank;
          debt[bank]--;
          check_debt(bank);

          // Only a REFab may take a bank to -8, so a REFpb below -7 is a pull-in too many.
          if (refresh_check && debt[bank] < DEBT_PULL_IN && debt[bank] >= -DEBT_LIMIT)
            flag("pull-in", $sformatf("%s pulled in to debt %0d", what, debt[bank]));
          count_refpb++;
        end

        RSD_CMD_REFAB: begin
          what = "REFab";
          channel_checks(now, what);
          all_idle_checks(now, what);
          refab_time = now;
          for (int b = 0; b < num_banks; b++) begin
            debt[b]--;
            check_debt(b);
          end
          count_refab++;
        end

        RSD_CMD_MRS: begin
          what = $sformatf("MRS MR%0d", mr);
          channel_checks(now, what);
          all_idle_checks(now, what);
          mode_reg[mr] = value;
          mrs_time = now;
          count_mrs++;
        end

        RSD_CMD_SRE: begin
          what = "SRE";
          channel_checks(now, what);
          all_idle_checks(now, what);

          // A tick in the clock of the SRE adds nothing.
          if (last_tick == now && refresh_running)
            for (int b = 0; b < num_banks; b++) debt[b]--;

          // Every positive debt is paid, except that a tick in the last three clocks may leave one.
          if (entry_check)
            for (int b = 0; b < num_banks; b++)
            if (debt[b] > ((last_tick != NEVER && now - last_tick <= 4 * RSD_CLOCK_PS) ? 1 : 0))
              flag("self-refresh entry", $sformatf("SRE with %s at debt %0d", bank_name(b), debt[b]));
          in_self_refresh = 1;
          sre_time = now;
          count_sre++;
        end

        default: begin
          if (!in_self_refresh) flag("state", "SRX outside self-refresh");
          need(now, sre_time, limit_ps[T_CKESR], "tCKESR", "SRX");
          in_self_refresh = 0;
          srx_time = now;
          for (int b = 0; b < BANK_SLOTS; b++) debt[b] = 0;
          interval_start = now + RSD_CLOCK_PS;
          next_tick = tick_time(refresh_rate);
        end
      endcase
    endfunction

    // COLUMN COMMANDS
    // Returns the storage key of the column, or NO_KEY when the bank has no open row.
    function automatic int col_command(longint now, bit write, bit ap, logic [RSD_SID_W-1:0] sid,
                                       logic [RSD_BG_W-1:0] bg, logic [RSD_BA_W-1:0] ba,
                                       logic [RSD_COL_W-1:0] col);
      int bank = {sid, bg, ba};
      string what = $sformatf(
          "%s%s %s col %0d", write ? "WR" : "RD", ap ? "A" : "", bank_name(bank), col
      );
      advance(now);
      channel_checks(now, what);
      if (!bank_exists(bank, what)) return NO_KEY;
      if (!bank_open[bank]) begin
        flag("state", {what, " to a closed bank"});
        return NO_KEY;
      end

      need(now, act_time[bank], limit_ps[T_RCD], "tRCD", what);
      need(now, col_any, RSD_TCCDS_PS, "tCCDS", what);
      need(now, col_group[bg], limit_ps[T_CCDL], "tCCDL", what);
      if (write) begin
        need(now, rd_any, limit_ps[T_RD2WR], "RD to WR", what);
      end else begin
        need(now, wr_any, limit_ps[T_WR2RDS], "WR to RD short", what);
        need(now, wr_group[bg], limit_ps[T_WR2RDL], "WR to RD long", what);
      end

      col_any = now;
      col_group[bg] = now;
      if (write) begin
        wr_any = now;
        wr_group[bg] = now;
        wr_time[bank] = now;
        count_wr++;
      end else begin
        rd_any = now;
        rd_time[bank] = now;
        count_rd++;
      end
      if (ap) begin
        bank_open[bank] = 0;
        pre_time[bank] =
            later(now + (write ? limit_ps[T_WR2PRE] : limit_ps[T_RTP]), act_time[bank] + limit_ps[T_RAS]);
        count_ap++;
      end
      return int'(((bank * (1 << RSD_ROW_W_MAX) + open_row[bank]) << RSD_COL_W) | col);
    endfunction

    // DATA
    function automatic void write_column(int key, column_t data);
      count_busy++;
      if (key != NO_KEY) memory[key] = data;
    endfunction

    function automatic column_t read_column(int key);
      count_busy++;
      if (key != NO_KEY && memory.exists(key)) return memory[key];
      return '0;
    endfunction

    function automatic column_t peek(int sid, int bg, int ba, int row, int col);
      int key = (((sid * 16 + bg * 4 + ba) * (1 << RSD_ROW_W_MAX) + row) << RSD_COL_W) | col;
      if (memory.exists(key)) return memory[key];
      return '0;
    endfunction

    function automatic logic [RSD_MR_VALUE_W-1:0] mode_register(int mr);
      return mode_reg[mr];
    endfunction

    // COUNTERS
    function automatic void clear_counters();
      count_rd = 0;
      count_wr = 0;
      count_busy = 0;
      count_act = 0;
      count_pre = 0;
      count_prea = 0;
      count_ap = 0;
      count_refpb = 0;
      count_refab = 0;
      count_mrs = 0;
      count_sre = 0;
    endfunction

  endclass


endpackage

module rsd_dev_model #(
    parameter integer NUM_BANKS = 48,
    parameter integer ROW_W = 15,
    parameter integer PC = 0
);

  rsd_dev_pkg::rsd_device device = new(NUM_BANKS, ROW_W, PC);

endmodule
