`timescale 1ps / 1ps

module tb_devmodel;

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

rsd_dev_model #(
      .NUM_BANKS(48),
      .ROW_W(15),
      .PC(0)
  ) u_dev ();

  rsd_dev_model #(
      .NUM_BANKS(16),
      .ROW_W(14),
      .PC(1)
  ) u_small ();

  int passes = 0;
  int failures = 0;
  int saved_limit;
  int saved_count;

  // COMMAND SHORTHANDS
  function automatic void act(longint t, int sid, int bg, int ba, int row = 1);
    u_dev.device.row_command(t, RSD_CMD_ACT, sid, bg, ba, row, 0, 0);
  endfunction

  function automatic void pre(longint t, int sid, int bg, int ba);
    u_dev.device.row_command(t, RSD_CMD_PRE, sid, bg, ba, 0, 0, 0);
  endfunction

  function automatic void row(longint t, int cmd, int sid = 0, int bg = 0, int ba = 0);
    u_dev.device.row_command(t, cmd, sid, bg, ba, 0, 0, 0);
  endfunction

  function automatic int rd(longint t, int sid, int bg, int ba, int col = 0, bit ap = 0);
    return u_dev.device.col_command(t, 0, ap, sid, bg, ba, col);
  endfunction

  function automatic int wr(longint t, int sid, int bg, int ba, int col = 0, bit ap = 0);
    return u_dev.device.col_command(t, 1, ap, sid, bg, ba, col);
  endfunction

  // CASE FRAME A case starts from a powered-up device. Violations the case expects are kept out of
  // the error count.
  function automatic void start(bit illegal);
    u_dev.device.power_up();
    u_small.device.power_up();
    u_dev.device.set_refresh_check(1);
    u_small.device.set_refresh_check(1);
    saved_count = rsd_tb_pkg::error_count;
    saved_limit = rsd_tb_pkg::error_limit;
    if (illegal) rsd_tb_pkg::error_limit = 0;
  endfunction

  function automatic bit seen(string rule);
    foreach (u_dev.device.violations[i]) if (u_dev.device.violations[i] == rule) return 1;
    foreach (u_small.device.violations[i]) if (u_small.device.violations[i] == rule) return 1;
    return 0;
  endfunction

  function automatic string all_seen();
    string text = "";
    foreach (u_dev.device.violations[i]) text = {text, " ", u_dev.device.violations[i]};
    foreach (u_small.device.violations[i]) text = {text, " ", u_small.device.violations[i]};
    return text;
  endfunction

  function automatic void report(string name, bit ok, string reason);
    if (ok) begin
      passes++;
      $display("PASS %s", name);
    end else begin
      failures++;
      $display("FAIL %s: %s", name, reason);
    end
  endfunction

  function automatic void legal(string name);
    int violations = u_dev.device.violations.size() + u_small.device.violations.size();
    report(name, violations == 0, {"flagged a legal sequence:", all_seen()});
  endfunction

  function automatic void illegal(string name, string rule);
    rsd_tb_pkg::error_limit = saved_limit;
    rsd_tb_pkg::error_count = saved_count;
    report(name, seen(rule), $sformatf("expected a %s violation, saw:%s", rule, all_seen()));
  endfunction

  function automatic void expect_value(string name, longint seen_value, longint expected);
    report(name, seen_value == expected, $sformatf("expected %0d, saw %0d", expected, seen_value));
  endfunction

  // TWO-COMMAND LIMITS
  // Each limit runs once exactly at its value, which must pass, and once a picosecond short, which
  // must be flagged under the limit's rule.
  task automatic limit_pair(string name, string rule, longint limit, int kind);
    for (int short_by = 0; short_by <= 1; short_by++) begin
      longint d = limit - short_by;
      start(short_by == 1);
      case (kind)
        0: begin  // tRCD
          act(0, 0, 0, 0);
          void'(rd(d, 0, 0, 0));
        end
        1: begin  // tRAS
          act(0, 0, 0, 0);
          pre(d, 0, 0, 0);
        end
        2: begin  // tRP after tRAS
          act(0, 0, 0, 0);
          pre(RSD_TRAS_PS + 50000, 0, 0, 0);
          act(RSD_TRAS_PS + 50000 + d, 0, 0, 0);
        end
        3: begin  // tRC, the PRE as late as tRP allows
          act(0, 0, 0, 0);
          pre(RSD_TRAS_PS, 0, 0, 0);
          act(d, 0, 0, 0);
        end
        4: begin  // tRRDS
          act(0, 0, 0, 0);
          act(d, 0, 1, 0);
        end
        5: begin  // tRRDL
          act(0, 0, 2, 0);
          act(d, 0, 2, 1);
        end
        6: begin  // tRRDL across stack IDs
          act(0, 0, 2, 0);
          act(d, 2, 2, 3);
        end
        7: begin  // tFAW
          act(0, 0, 0, 0);
          act(4000, 0, 1, 0);
          act(8000, 0, 2, 0);
          act(12000, 0, 3, 0);
          act(d, 0, 0, 1);
        end
        8: begin  // tCCDS
          act(0, 0, 0, 0);
          act(4000, 0, 1, 0);
          void'(rd(20000, 0, 0, 0));
          void'(rd(20000 + d, 0, 1, 0));
        end
        9: begin  // tCCDL, two banks of one group
          act(0, 0, 3, 0);
          act(4000, 0, 3, 1);
          void'(rd(20000, 0, 3, 0));
          void'(rd(20000 + d, 0, 3, 1));
        end
        10: begin  // tCCDL, one bank
          act(0, 1, 1, 1);
          void'(wr(20000, 1, 1, 1, 0));
          void'(wr(20000 + d, 1, 1, 1, 1));
        end
        11: begin  // tRTP past tRAS
          act(0, 0, 0, 0);
          void'(rd(40000, 0, 0, 0));
          pre(40000 + d, 0, 0, 0);
        end
        12: begin  // RD to WR
          act(0, 0, 0, 0);
          act(4000, 0, 1, 0);
          void'(rd(20000, 0, 0, 0));
          void'(wr(20000 + d, 0, 1, 0));
        end
        13: begin  // WR to RD, other group
          act(0, 0, 0, 0);
          act(4000, 0, 1, 0);
          void'(wr(20000, 0, 0, 0));
          void'(rd(20000 + d, 0, 1, 0));
        end
        14: begin  // WR to RD, same group in another stack ID
          act(0, 0, 2, 0);
          act(4000, 1, 2, 3);
          void'(wr(20000, 0, 2, 0));
          void'(rd(20000 + d, 1, 2, 3));
        end
        15: begin  // WR to PRE
          act(0, 0, 0, 0);
          void'(wr(20000, 0, 0, 0));
          pre(20000 + d, 0, 0, 0);
        end
        16: begin  // RD with auto-precharge where tRTP decides
          act(0, 0, 0, 0);
          void'(rd(40000, 0, 0, 0, 0, 1));
          act(40000 + RSD_TRTP_PS + d, 0, 0, 0);
        end
        17: begin  // RD with auto-precharge where tRAS decides
          act(0, 0, 0, 0);
          void'(rd(RSD_TRCD_PS, 0, 0, 0, 0, 1));
          act(RSD_TRAS_PS + d, 0, 0, 0);
        end
        18: begin  // WR with auto-precharge
          act(0, 0, 0, 0);
          void'(wr(20000, 0, 0, 0, 0, 1));
          act(20000 + RSD_TWR2PRE_PS + d, 0, 0, 0);
        end
        19: begin  // tRFCpb to ACT
          row(0, RSD_CMD_REFPB, 0, 1, 2);
          act(d, 0, 1, 2);
        end
        20: begin  // tRFCpb to REFpb of the same bank
          row(0, RSD_CMD_REFPB, 0, 1, 2);
          row(d, RSD_CMD_REFPB, 0, 1, 2);
        end
        21: begin  // tRREFD to REFpb
          row(0, RSD_CMD_REFPB, 0, 0, 0);
          row(d, RSD_CMD_REFPB, 0, 0, 1);
        end
        22: begin  // tRREFD to ACT
          row(0, RSD_CMD_REFPB, 0, 0, 0);
          act(d, 1, 3, 1);
        end
        23: begin  // tRFCab
          row(0, RSD_CMD_REFAB);
          act(d, 0, 0, 0);
        end
        24: begin  // tRFCab to MRS
          row(0, RSD_CMD_REFAB);
          u_dev.device.row_command(d, RSD_CMD_MRS, 0, 0, 0, 0, 3, 8'h5a);
        end
        25: begin  // tMRD
          u_dev.device.row_command(0, RSD_CMD_MRS, 0, 0, 0, 0, 1, 8'h11);
          act(d, 0, 0, 0);
        end
        26: begin  // tCKESR
          row(0, RSD_CMD_SRE);
          row(d, RSD_CMD_SRX);
        end
        27: begin  // tXS
          row(0, RSD_CMD_SRE);
          row(RSD_TCKESR_PS, RSD_CMD_SRX);
          act(RSD_TCKESR_PS + d, 0, 0, 0);
        end
        28: begin  // tRP to REFpb
          act(0, 0, 0, 0);
          pre(RSD_TRAS_PS, 0, 0, 0);
          row(RSD_TRAS_PS + d, RSD_CMD_REFPB, 0, 0, 0);
        end
        29: begin  // tRP after PREA to REFab
          act(0, 0, 0, 0);
          act(4000, 0, 1, 0);
          row(40000, RSD_CMD_PREA);
          row(40000 + d, RSD_CMD_REFAB);
        end
        30: begin  // auto-precharge to REFab
          act(0, 0, 0, 0);
          void'(wr(20000, 0, 0, 0, 0, 1));
          row(20000 + RSD_TWR2PRE_PS + d, RSD_CMD_REFAB);
        end
        31: begin  // tRFCpb to REFab
          row(0, RSD_CMD_REFPB, 2, 3, 3);
          row(d, RSD_CMD_REFAB);
        end
        32: begin  // tRP to SRE
          act(0, 0, 0, 0);
          pre(RSD_TRAS_PS, 0, 0, 0);
          row(RSD_TRAS_PS + d, RSD_CMD_SRE);
        end
        33: begin  // tRAS through PREA
          act(0, 0, 1, 1);
          row(d, RSD_CMD_PREA);
        end
        34: begin  // tWR through PREA
          act(0, 0, 1, 1);
          void'(wr(20000, 0, 1, 1));
          row(20000 + d, RSD_CMD_PREA);
        end
        default: begin  // tRCD of a WR
          act(0, 2, 0, 0);
          void'(wr(d, 2, 0, 0));
        end
      endcase
      if (short_by == 0) legal({name, " at limit"});
      else illegal({name, " 1 ps short"}, rule);
    end
  endtask

  // STATE RULES
  task automatic state_cases();
    start(1);
    void'(rd(20000, 0, 0, 0));
    illegal("RD to an idle bank", "state");

    start(1);
    void'(wr(20000, 0, 0, 0));
    illegal("WR to an idle bank", "state");

    start(1);
    act(0, 0, 0, 0);
    void'(rd(20000, 0, 0, 0, 0, 1));
    void'(rd(22500, 0, 0, 0, 1));
    illegal("RD after auto-precharge of its bank", "state");

    start(1);
    act(0, 0, 0, 0);
    act(RSD_TRC_PS, 0, 0, 0);
    illegal("ACT to an open bank", "state");

    start(1);
    act(0, 0, 0, 0);
    row(RSD_TRC_PS, RSD_CMD_REFPB, 0, 0, 0);
    illegal("REFpb to an open bank", "state");

    start(1);
    act(0, 0, 0, 0);
    row(RSD_TRC_PS, RSD_CMD_REFAB);
    illegal("REFab with a bank open", "state");

    start(1);
    act(0, 1, 2, 3);
    u_dev.device.row_command(RSD_TRC_PS, RSD_CMD_MRS, 0, 0, 0, 0, 2, 8'h01);
    illegal("MRS with a bank open", "state");

    start(1);
    act(0, 1, 2, 3);
    row(RSD_TRC_PS, RSD_CMD_SRE);
    illegal("SRE with a bank open", "state");

    start(1);
    row(0, RSD_CMD_SRE);
    act(RSD_TXS_PS, 0, 0, 0);
    illegal("ACT in self-refresh", "self-refresh");

    start(1);
    row(0, RSD_CMD_SRE);
    row(RSD_TXS_PS, RSD_CMD_REFAB);
    illegal("REFab in self-refresh", "self-refresh");

    start(1);
    row(0, RSD_CMD_SRX);
    illegal("SRX outside self-refresh", "state");

    start(1);
    row(0, RSD_CMD_REFPB, 0, 0, 0);
    pre(RSD_TRREFD_PS, 0, 0, 0);
    illegal("PRE to a bank in refresh", "tRFCpb");

    start(1);
    u_small.device.row_command(0, RSD_CMD_ACT, 1, 0, 0, 5, 0, 0);
    illegal("ACT to a stack ID beyond NUM_BANKS", "address");

    start(0);
    u_small.device.row_command(0, RSD_CMD_ACT, 0, 3, 3, 5, 0, 0);
    u_small.device.row_command(RSD_TRC_PS, RSD_CMD_PREA, 0, 0, 0, 0, 0, 0);
    u_small.device.row_command(RSD_TRC_PS + RSD_TRP_PS, RSD_CMD_REFAB, 0, 0, 0, 0, 0, 0);
    legal("16-bank device, ACT, PREA and REFab");

    start(0);
    act(0, 0, 0, 0);
    pre(RSD_TRAS_PS, 0, 0, 0);
    pre(RSD_TRAS_PS + 1250, 0, 0, 0);
    pre(RSD_TRAS_PS + 2500, 1, 1, 1);
    legal("PRE to an idle bank");

    start(0);
    act(0, 0, 0, 0);
    act(RSD_TRRDS_PS, 0, 1, 0);
    act(2 * RSD_TRRDS_PS, 0, 2, 0);
    act(3 * RSD_TRRDS_PS, 0, 3, 0);
    for (int i = 0; i < 8; i++) begin
      longint t = 3 * RSD_TRRDS_PS + RSD_TRCD_PS + i * RSD_SLOT_PS;
      int group = (i < 4) ? (i % 2) : (i % 2) + ((i < 6) ? 2 : 0);
      void'(rd(t, 0, group, 0, i % 4, i >= 4));
    end
    legal("dual-slot read stream over two groups at full rate");

    start(0);
    row(0, RSD_CMD_SRE);
    row(RSD_TCKESR_PS, RSD_CMD_SRX);
    row(RSD_TCKESR_PS + RSD_TXS_PS, RSD_CMD_REFAB);
    u_dev.device.row_command(RSD_TCKESR_PS + RSD_TXS_PS + RSD_TRFCAB_PS, RSD_CMD_MRS, 0, 0, 0, 0, 4,
                             8'h33);
    act(RSD_TCKESR_PS + RSD_TXS_PS + RSD_TRFCAB_PS + RSD_TMRD_PS, 0, 0, 0);
    legal("self-refresh exit, REFab, MRS and ACT at their limits");
    expect_value("MRS stores its value", u_dev.device.mode_register(4), 'h33);
  endtask

  // PROGRAMMED TIMINGS, RATE CHANGES, REFRESH ORDER AND SELF-REFRESH ENTRY
  task automatic programmed_cases();
    // tRC of 30 slots below tRAS of 45 plus tRP of 17: each limit holds on its own.
    start(0);
    u_dev.device.set_timing(rsd_dev_pkg::T_RAS, 45);
    u_dev.device.set_timing(rsd_dev_pkg::T_RP, 17);
    u_dev.device.set_timing(rsd_dev_pkg::T_RC, 30);
    act(0, 0, 0, 0);
    pre(45 * RSD_SLOT_PS, 0, 0, 0);
    act(62 * RSD_SLOT_PS, 0, 0, 0);
    legal("programmed tRAS and tRP with tRC below their sum");

    start(1);
    u_dev.device.set_timing(rsd_dev_pkg::T_RAS, 45);
    u_dev.device.set_timing(rsd_dev_pkg::T_RC, 30);
    act(0, 0, 0, 0);
    pre(44 * RSD_SLOT_PS, 0, 0, 0);
    illegal("programmed tRAS one slot short", "tRAS");

    start(1);
    u_dev.device.set_timing(rsd_dev_pkg::T_RC, 70);
    act(0, 0, 0, 0);
    pre(RSD_TRAS_PS, 0, 0, 0);
    act(69 * RSD_SLOT_PS, 0, 0, 0);
    illegal("programmed tRC of 70 slots", "tRC");

    start(0);
    u_dev.device.set_timing(rsd_dev_pkg::T_RCD, 0);
    act(0, 0, 0, 0);
    void'(rd(0, 0, 0, 0));
    legal("programmed tRCD of zero");

    // A programmed tREFI sets the interval, 1,200 slots ticking every 600 clocks at 1x.
    start(0);
    u_dev.device.set_timing(rsd_dev_pkg::T_REFI, 1200);
    u_dev.device.advance(2 * 600 * RSD_CLOCK_PS - RSD_CLOCK_PS);
    expect_value("two ticks of a programmed tREFI", u_dev.device.bank_debt(0), 8);

    // A step to 4x late in an interval gives one tick at once, then the 4x interval.
    start(0);
    u_dev.device.advance(1500 * RSD_CLOCK_PS);
    u_dev.device.set_refresh_rate(4, 1500 * RSD_CLOCK_PS + RSD_CLOCK_PS / 2);
    u_dev.device.advance(1501 * RSD_CLOCK_PS + RSD_CLOCK_PS / 2);
    expect_value("one tick at a late step to 4x", u_dev.device.bank_debt(0), 7);
    u_dev.device.advance(1501 * RSD_CLOCK_PS + 389 * RSD_CLOCK_PS);
    expect_value("no second tick before the 4x interval", u_dev.device.bank_debt(0), 7);
    u_dev.device.advance(1501 * RSD_CLOCK_PS + 391 * RSD_CLOCK_PS);
    expect_value("second tick after the 4x interval", u_dev.device.bank_debt(0), 8);
    legal("a late step to 4x stays within the limit");

    // Refresh order: the highest debt first, the lowest index among equal debts
    start(1);
    u_dev.device.order_check = 1;
    row(0, RSD_CMD_REFPB, 0, 0, 0);
    for (int c = 0; c < 100; c++) u_dev.device.end_clock(longint'(c) * RSD_CLOCK_PS);
    row(100 * RSD_CLOCK_PS, RSD_CMD_REFPB, 0, 0, 0);
    u_dev.device.order_check = 0;
    illegal("REFpb to a lower debt while a closed bank owes more", "refresh order");

    start(1);
    u_dev.device.order_check = 1;
    for (int c = 0; c < 6; c++) u_dev.device.end_clock(longint'(c) * RSD_CLOCK_PS);
    row(10 * RSD_CLOCK_PS, RSD_CMD_REFPB, 0, 1, 1);
    u_dev.device.order_check = 0;
    illegal("REFpb to a higher index among equal debts", "refresh order");

    start(0);
    u_dev.device.order_check = 1;
    for (int c = 0; c < 6; c++) u_dev.device.end_clock(longint'(c) * RSD_CLOCK_PS);
    row(10 * RSD_CLOCK_PS, RSD_CMD_REFPB, 0, 0, 0);
    u_dev.device.order_check = 0;
    legal("REFpb to the lowest index among equal debts");

    // SRE with a debt left
    start(1);
    u_dev.device.entry_check = 1;
    u_dev.device.stop_refresh();
    row(0, RSD_CMD_SRE);
    u_dev.device.entry_check = 0;
    illegal("SRE with debt 6", "self-refresh entry");

    start(0);
    u_dev.device.entry_check = 1;
    u_dev.device.stop_refresh();
    for (int i = 0; i < 6; i++) row(i * RSD_TRFCAB_PS, RSD_CMD_REFAB);
    row(6 * RSD_TRFCAB_PS, RSD_CMD_SRE);
    u_dev.device.entry_check = 0;
    legal("SRE with every debt paid");
  endtask

  // REFRESH DEBT
  task automatic refresh_cases();
    start(0);
    u_dev.device.advance(2 * RSD_TREFI_PS);
    legal("debt 8 after two ticks from the reset level");
    expect_value("debt after two ticks", u_dev.device.bank_debt(5), 8);

    start(1);
    u_dev.device.advance(3 * RSD_TREFI_PS);
    illegal("debt 9 after three ticks", "refresh debt");

    start(0);
    for (int tick = 0; tick < 6; tick++) begin
      longint base = tick * longint'(RSD_TREFI_PS) + 1000;
      for (int b = 0; b < 48; b++)
      row(base + b * RSD_TRREFD_PS, RSD_CMD_REFPB, b >> 4, (b >> 2) & 3, b & 3);
    end
    u_dev.device.advance(6 * RSD_TREFI_PS + 1000);
    legal("one REFpb per bank and tick keeps the debt");
    expect_value("debt after six paid ticks", u_dev.device.bank_debt(47), 6);

    start(0);
    u_dev.device.set_refresh_rate(4);
    u_dev.device.advance(2 * (RSD_TREFI_PS / 4));
    legal("two ticks at the 4x rate");

    start(1);
    u_dev.device.set_refresh_rate(4);
    u_dev.device.advance(3 * (RSD_TREFI_PS / 4));
    illegal("three ticks at the 4x rate", "refresh debt");

    start(1);
    u_dev.device.set_refresh_rate(2);
    u_dev.device.advance(3 * (RSD_TREFI_PS / 2) - RSD_CLOCK_PS - 1);
    if (u_dev.device.violations.size() != 0)
      report("2x rate tick spacing", 0, "flagged before the third tick");
    u_dev.device.advance(3 * (RSD_TREFI_PS / 2));
    illegal("three ticks at the 2x rate", "refresh debt");

    start(0);
    for (int i = 0; i < 13; i++) row(i * RSD_TRFCPB_PS, RSD_CMD_REFPB, 0, 0, 0);
    legal("thirteen REFpb pull one bank in to -7");

    start(1);
    for (int i = 0; i < 14; i++) row(i * RSD_TRFCPB_PS, RSD_CMD_REFPB, 0, 0, 0);
    illegal("fourteen REFpb pull one bank in to -8", "pull-in");

    start(1);
    for (int i = 0; i < 15; i++) row(i * RSD_TRFCPB_PS, RSD_CMD_REFPB, 0, 0, 0);
    illegal("fifteen REFpb pull one bank past -8", "refresh debt");

    start(0);
    for (int i = 0; i < 15; i++) row(i * RSD_TRFCAB_PS, RSD_CMD_REFAB);
    legal("fifteen REFab across one tick reach -8");

    start(1);
    for (int i = 0; i < 16; i++) row(i * RSD_TRFCAB_PS, RSD_CMD_REFAB);
    illegal("sixteen REFab across one tick pass -8", "refresh debt");

    start(0);
    u_dev.device.set_refresh_check(0);
    u_dev.device.advance(12 * RSD_TREFI_PS);
    legal("no refresh check when switched off");

    start(0);
    row(0, RSD_CMD_SRE);
    u_dev.device.advance(20_000_000);
    row(20_000_000, RSD_CMD_SRX);
    expect_value("self-refresh clears the debt", u_dev.device.bank_debt(0), 0);
    u_dev.device.advance(52_000_000);
    legal("eight ticks after self-refresh exit");

    start(1);
    row(0, RSD_CMD_SRE);
    row(20_000_000, RSD_CMD_SRX);
    u_dev.device.advance(56_000_000);
    illegal("nine ticks after self-refresh exit", "refresh debt");

    start(0);
    for (int i = 0; i < 11; i++) row(i * RSD_TRFCAB_PS, RSD_CMD_REFAB);
    u_dev.device.stop_refresh();
    u_dev.device.advance(40 * RSD_TREFI_PS);
    expect_value("no ticks while refresh is stopped", u_dev.device.bank_debt(3), -5);
    u_dev.device.start_refresh(40 * RSD_TREFI_PS);
    expect_value("refresh start raises the debt to the forced level", u_dev.device.bank_debt(3), 6);
    u_dev.device.advance(42 * RSD_TREFI_PS - RSD_CLOCK_PS - 1);
    expect_value("ticks restart from the refresh start", u_dev.device.bank_debt(3), 7);
    u_dev.device.power_up();
    u_dev.device.advance(2 * RSD_TREFI_PS);
    u_dev.device.start_refresh(2 * RSD_TREFI_PS);
    expect_value("refresh start keeps a higher debt", u_dev.device.bank_debt(3), 8);
    legal("refresh stop and start");
  endtask

  // DATA AND COUNTERS
  task automatic data_cases();
    int key;
    logic [RSD_COL_DATA_W-1:0] pattern = {8{32'hdeadbeef}};
    start(0);
    act(0, 1, 2, 3, 777);
    key = wr(RSD_TRCD_PS, 1, 2, 3, 9);
    u_dev.device.write_column(key, pattern);
    key = rd(RSD_TRCD_PS + RSD_TWR2RDL_PS, 1, 2, 3, 9);
    report("read returns the written column", u_dev.device.read_column(key) === pattern,
           "data differs");
    key = rd(RSD_TRCD_PS + RSD_TWR2RDL_PS + RSD_TCCDL_PS, 1, 2, 3, 10);
    report("unwritten column reads zero", u_dev.device.read_column(key) === '0, "data not zero");
    report("peek sees the column", u_dev.device.peek(1, 2, 3, 777, 9) === pattern, "peek differs");
    report("other row is separate", u_dev.device.peek(1, 2, 3, 776, 9) === '0, "row aliased");
    report("other bank is separate", u_dev.device.peek(0, 2, 3, 777, 9) === '0, "bank aliased");
    legal("data sequence");

    start(0);
    act(0, 0, 0, 0);
    act(RSD_TRRDS_PS, 0, 1, 0);
    key = wr(RSD_TRCD_PS + RSD_TRRDS_PS, 0, 1, 0, 0);
    u_dev.device.write_column(key, pattern);
    key = rd(RSD_TRCD_PS + RSD_TRRDS_PS + RSD_TWR2RDS_PS, 0, 0, 0, 0, 1);
    void'(u_dev.device.read_column(key));
    pre(60000, 0, 1, 0);
    row(100000, RSD_CMD_PREA);
    row(120000, RSD_CMD_REFPB, 0, 0, 0);
    row(300000, RSD_CMD_REFAB);
    legal("counter sequence");
    expect_value("ACT count", u_dev.device.count_act, 2);
    expect_value("RD count", u_dev.device.count_rd, 1);
    expect_value("WR count", u_dev.device.count_wr, 1);
    expect_value("busy slot count", u_dev.device.count_busy, 2);
    expect_value("PRE count", u_dev.device.count_pre, 1);
    expect_value("PREA count", u_dev.device.count_prea, 1);
    expect_value("auto-precharge count", u_dev.device.count_ap, 1);
    expect_value("REFpb count", u_dev.device.count_refpb, 1);
    expect_value("REFab count", u_dev.device.count_refab, 1);
    u_dev.device.clear_counters();
    expect_value("counters clear", u_dev.device.count_act + u_dev.device.count_refab, 0);
  endtask

  initial begin
    // Let the models read their plusargs first.
    #1;
    if ($test$plusargs("NO_REFRESH_CHECK"))
      report("+NO_REFRESH_CHECK switches the refresh check off",
             !u_dev.device.refresh_check && !u_small.device.refresh_check, "the check is still on");
    else
      report("refresh check on by default",
             u_dev.device.refresh_check && u_small.device.refresh_check, "the check is off");

    limit_pair("tRCD", "tRCD", RSD_TRCD_PS, 0);
    limit_pair("tRCD of WR", "tRCD", RSD_TRCD_PS, 99);
    limit_pair("tRAS", "tRAS", RSD_TRAS_PS, 1);
    limit_pair("tRP", "tRP", RSD_TRP_PS, 2);
    limit_pair("tRC", "tRC", RSD_TRC_PS, 3);
    limit_pair("tRRDS", "tRRDS", RSD_TRRDS_PS, 4);
    limit_pair("tRRDL", "tRRDL", RSD_TRRDL_PS, 5);
    limit_pair("tRRDL across SIDs", "tRRDL", RSD_TRRDL_PS, 6);
    limit_pair("tFAW", "tFAW", RSD_TFAW_PS, 7);
    limit_pair("tCCDS", "tCCDS", RSD_TCCDS_PS, 8);
    limit_pair("tCCDL", "tCCDL", RSD_TCCDL_PS, 9);
    limit_pair("tCCDL one bank", "tCCDL", RSD_TCCDL_PS, 10);
    limit_pair("tRTP", "tRTP", RSD_TRTP_PS, 11);
    limit_pair("RD to WR", "RD to WR", RSD_TRD2WR_PS, 12);
    limit_pair("WR to RD short", "WR to RD short", RSD_TWR2RDS_PS, 13);
    limit_pair("WR to RD long across SIDs", "WR to RD long", RSD_TWR2RDL_PS, 14);
    limit_pair("WR to PRE", "WR to PRE", RSD_TWR2PRE_PS, 15);
    limit_pair("RDA by tRTP", "tRP", RSD_TRP_PS, 16);
    limit_pair("RDA by tRAS", "tRP", RSD_TRP_PS, 17);
    limit_pair("WRA", "tRP", RSD_TRP_PS, 18);
    limit_pair("tRFCpb to ACT", "tRFCpb", RSD_TRFCPB_PS, 19);
    limit_pair("tRFCpb to REFpb", "tRFCpb", RSD_TRFCPB_PS, 20);
    limit_pair("tRREFD to REFpb", "tRREFD", RSD_TRREFD_PS, 21);
    limit_pair("tRREFD to ACT", "tRREFD", RSD_TRREFD_PS, 22);
    limit_pair("tRFCab", "tRFCab", RSD_TRFCAB_PS, 23);
    limit_pair("tRFCab to MRS", "tRFCab", RSD_TRFCAB_PS, 24);
    limit_pair("tMRD", "tMRD", RSD_TMRD_PS, 25);
    limit_pair("tCKESR", "tCKESR", RSD_TCKESR_PS, 26);
    limit_pair("tXS", "tXS", RSD_TXS_PS, 27);
    limit_pair("tRP to REFpb", "tRP", RSD_TRP_PS, 28);
    limit_pair("tRP after PREA to REFab", "tRP", RSD_TRP_PS, 29);
    limit_pair("WRA to REFab", "tRP", RSD_TRP_PS, 30);
    limit_pair("tRFCpb to REFab", "tRFCpb", RSD_TRFCPB_PS, 31);
    limit_pair("tRP to SRE", "tRP", RSD_TRP_PS, 32);
    limit_pair("tRAS through PREA", "tRAS", RSD_TRAS_PS, 33);
    limit_pair("WR to PRE through PREA", "WR to PRE", RSD_TWR2PRE_PS, 34);
    state_cases();
    refresh_cases();
    data_cases();
    programmed_cases();

    if (rsd_tb_pkg::error_count != 0) begin
      failures++;
      $display("FAIL devmodel: %0d unexpected model errors", rsd_tb_pkg::error_count);
    end
    $display("devmodel: %0d passed, %0d failed", passes, failures);
    if (failures != 0) $fatal(1, "devmodel unit test failed");
    $finish;
  end

endmodule
