`timescale 1ps / 1ps

module rsd_phy_model #(
    parameter integer NUM_BANKS = 48,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    phy_row_valid,
    phy_row_cmd,
    phy_row_sid,
    phy_row_bg,
    phy_row_ba,
    phy_row_row,
    phy_row_mr,
    phy_row_value,
    phy_col_valid,
    phy_col_write,
    phy_col_ap,
    phy_col_sid,
    phy_col_bg,
    phy_col_ba,
    phy_col_col,
    phy_wdata_valid,
    phy_wdata,
    phy_rdata_valid,
    phy_rdata,
    phy_init_complete,
    phy_update_req,
    phy_update_ack,
    ctrl_update_req,
    ctrl_update_ack
);

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer NUM_COL_PORTS = RSD_NUM_PC * RSD_NUM_SLOTS;  // index PC*2+SLOT
  localparam integer UPDATE_HOLD_MAX = RSD_UPDATE_HOLD_MAX_PS / RSD_CLOCK_PS;  // clocks
  localparam integer REFAB_CLOCKS = RSD_TRFCAB_PS / RSD_CLOCK_PS;
  localparam integer REFPB_CLOCKS = 10;  // a PRE and a REFpb, five clocks each
  localparam integer REFPB_REPEAT_CLOCKS = RSD_TRFCPB_PS / RSD_CLOCK_PS;
  localparam longint REFRESH_LOG_PS = 64'd8192 * RSD_CLOCK_PS;  // longer than any bound and tRFCab
  // Worst case of the acknowledge bound table for the bank count, whatever refresh runs before the ack
  localparam integer UPDATE_ACK_LIMIT = (NUM_BANKS <= 16) ? 516 : (NUM_BANKS <= 32) ? 608 : 800;
  localparam integer DEBT_FORCED = 6;  // refresh debt of a forced bank
  localparam integer READY_CLOCKS = 2;  // phy_init_complete to READY without the register block

  // Set where the specification serves first a PHY request that rises in a controller quiesce, before
  // ctrl_update_req, and counts its ack bound from its rise. When clear, every request that meets
  // ctrl_update_req before its ack counts from the clock after ctrl_update_req drops.
  localparam bit QUIESCE_SERVES_PHY = 1'b0;

  typedef logic [RSD_COL_DATA_W-1:0] column_t;

  typedef struct {
    longint at;  // time of the edge that sampled the command
    int pc;
    bit all_bank;
    int bank;
    bit forced;  // REFpb to a bank at the forced level
  } refresh_record_t;

  // Terms of the per-PC acknowledge bound over one window
  typedef struct {
    int refabs;
    int forced_refpbs;
    int most_to_one_bank;
    int refab_carry;
    int clocks;
  } bound_terms_t;

  input wire clk;
  input wire rst_n;

  // ROW SLOT
  input wire [RSD_NUM_PC-1:0] phy_row_valid;
  input wire [RSD_NUM_PC*RSD_ROW_CMD_W-1:0] phy_row_cmd;
  input wire [RSD_NUM_PC*RSD_SID_W-1:0] phy_row_sid;
  input wire [RSD_NUM_PC*RSD_BG_W-1:0] phy_row_bg;
  input wire [RSD_NUM_PC*RSD_BA_W-1:0] phy_row_ba;
  input wire [RSD_NUM_PC*ROW_W-1:0] phy_row_row;
  input wire [RSD_NUM_PC*RSD_MR_NUM_W-1:0] phy_row_mr;
  input wire [RSD_NUM_PC*RSD_MR_VALUE_W-1:0] phy_row_value;

  // COLUMN SLOTS
  input wire [NUM_COL_PORTS-1:0] phy_col_valid;
  input wire [NUM_COL_PORTS-1:0] phy_col_write;
  input wire [NUM_COL_PORTS-1:0] phy_col_ap;
  input wire [NUM_COL_PORTS*RSD_SID_W-1:0] phy_col_sid;
  input wire [NUM_COL_PORTS*RSD_BG_W-1:0] phy_col_bg;
  input wire [NUM_COL_PORTS*RSD_BA_W-1:0] phy_col_ba;
  input wire [NUM_COL_PORTS*RSD_COL_W-1:0] phy_col_col;

  // DATA
  input wire [NUM_COL_PORTS-1:0] phy_wdata_valid;
  input wire [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_wdata;
  output logic [NUM_COL_PORTS-1:0] phy_rdata_valid;
  output logic [NUM_COL_PORTS*RSD_COL_DATA_W-1:0] phy_rdata;

  // CHANNEL CONTROL
  output logic phy_init_complete;
  output logic phy_update_req;
  input wire phy_update_ack;
  input wire ctrl_update_req;
  output logic ctrl_update_ack;

  // SETTINGS
  int read_latency = 9;
  int init_clocks = 16;  // reset release to phy_init_complete
  int ctrl_update_delay = 8;  // ctrl_update_req to ctrl_update_ack
  bit ctrl_update_long = 0;  // let the controller update hold run past 1 us

  // OWED DATA
  typedef struct {
    longint clock;
    int port;
    int key;
  } write_owed_t;

  typedef struct {
    longint clock;
    logic [NUM_COL_PORTS-1:0] valid;
    column_t data[NUM_COL_PORTS];
  } read_owed_t;

  write_owed_t writes_owed[$];
  read_owed_t reads_owed[$];
  refresh_record_t refresh_log[$];

  // RUN STATE
  longint clock;  // clock whose port values are sampled at this edge
  longint edge_time;  // start of that clock, in ps
  longint clocks_counted;  // since the last counter clear
  int init_count;
  longint last_edge;
  bit update_acked;
  int update_wait;
  int update_unforced[RSD_NUM_PC];  // REFpb below the forced level while the ack is awaited
  int update_unforced_max;  // largest of those counts in one update
  int update_owed_max;  // most banks of one PC owing refresh below the forced level at a request that met
                        // a forced bank
  int update_wait_max;  // longest ack wait
  logic prev_update_req;
  bit update_after_ctrl;  // the ack bound counts from the clock after ctrl_update_req drops
  int ctrl_update_count;
  logic prev_ctrl_update_req;

  initial begin
    void'($value$plusargs("RD_LAT=%d", read_latency));
    void'($value$plusargs("PHY_INIT_CLOCKS=%d", init_clocks));
    void'($value$plusargs("CTRL_UPDATE_DELAY=%d", ctrl_update_delay));
    if (read_latency < RSD_PHY_RD_LAT_MIN || read_latency > RSD_PHY_RD_LAT_MAX)
      rsd_tb_pkg::fail(
          "phy", $sformatf(
          "+RD_LAT=%0d is outside %0d to %0d", read_latency, RSD_PHY_RD_LAT_MIN, RSD_PHY_RD_LAT_MAX
          ));
    phy_rdata_valid = '0;
    phy_rdata = '0;
    phy_init_complete = 0;
    phy_update_req = 0;
    ctrl_update_ack = 0;
    clock = -1;
    edge_time = 0;
    clocks_counted = 0;
    init_count = 0;
    last_edge = -1;
    update_acked = 0;
    update_wait = 0;
    update_unforced = '{default: 0};
    update_unforced_max = 0;
    update_owed_max = 0;
    update_wait_max = 0;
    prev_update_req = 0;
    update_after_ctrl = 0;
    ctrl_update_count = 0;
    prev_ctrl_update_req = 0;
  end

  // DEVICE PER PSEUDO-CHANNEL
  for (genvar pc = 0; pc < RSD_NUM_PC; pc++) begin : g_pc
    rsd_dev_model #(
        .NUM_BANKS(NUM_BANKS),
        .ROW_W(ROW_W),
        .PC(pc)
    ) u_dev ();
  end

  function automatic void dev_row(int pc, longint now, int cmd, int sid, int bg, int ba, int row,
                                  int mr, int value);
    if (pc == 0) g_pc[0].u_dev.device.row_command(now, cmd, sid, bg, ba, row, mr, value);
    else g_pc[1].u_dev.device.row_command(now, cmd, sid, bg, ba, row, mr, value);
  endfunction

  function automatic int dev_col(int pc, longint now, bit write, bit ap, int sid, int bg, int ba,
                                 int col);
    if (pc == 0) return g_pc[0].u_dev.device.col_command(now, write, ap, sid, bg, ba, col);
    return g_pc[1].u_dev.device.col_command(now, write, ap, sid, bg, ba, col);
  endfunction

  function automatic void dev_write(int pc, int key, column_t data);
    if (pc == 0) g_pc[0].u_dev.device.write_column(key, data);
    else g_pc[1].u_dev.device.write_column(key, data);
  endfunction

  function automatic column_t dev_read(int pc, int key);
    if (pc == 0) return g_pc[0].u_dev.device.read_column(key);
    return g_pc[1].u_dev.device.read_column(key);
  endfunction

  function automatic void dev_advance(longint now);
    g_pc[0].u_dev.device.advance(now);
    g_pc[1].u_dev.device.advance(now);
  endfunction

  function automatic void dev_start_refresh(longint now);
    g_pc[0].u_dev.device.start_refresh(now);
    g_pc[1].u_dev.device.start_refresh(now);
  endfunction

  function automatic void dev_end_clock(longint now);
    g_pc[0].u_dev.device.end_clock(now);
    g_pc[1].u_dev.device.end_clock(now);
  endfunction

  function automatic void dev_stop_refresh();
    g_pc[0].u_dev.device.stop_refresh();
    g_pc[1].u_dev.device.stop_refresh();
  endfunction

  // COMMANDS AND DATA
  function automatic bit any_command();
    return (|phy_row_valid) || (|phy_col_valid);
  endfunction

  // Bank index (SID * 16 + BG * 4 + BA) of the row slot of a PC
  function automatic int row_slot_bank(int pc);
    return {
      phy_row_sid[pc*RSD_SID_W+:RSD_SID_W],
      phy_row_bg[pc*RSD_BG_W+:RSD_BG_W],
      phy_row_ba[pc*RSD_BA_W+:RSD_BA_W]
    };
  endfunction

  function automatic void same_clock_rules(int pc);
    int port0 = pc * RSD_NUM_SLOTS;
    int port1 = port0 + 1;
    int row_cmd = phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W];
    int row_bank = row_slot_bank(pc);
    if (phy_col_valid[port0] && phy_col_valid[port1]) begin
      if (phy_col_write[port0] != phy_col_write[port1])
        rsd_tb_pkg::fail("phy", $sformatf("PC%0d slot 0 and slot 1 differ in direction", pc));
      if (phy_col_bg[port0*RSD_BG_W+:RSD_BG_W] == phy_col_bg[port1*RSD_BG_W+:RSD_BG_W])
        rsd_tb_pkg::fail("phy", $sformatf("PC%0d slot 0 and slot 1 in one bank group", pc));
      if (phy_col_col[port0*RSD_COL_W+:RSD_POS_W] == phy_col_col[port1*RSD_COL_W+:RSD_POS_W])
        rsd_tb_pkg::fail("phy", $sformatf("PC%0d slot 0 and slot 1 at one column position", pc));
    end
    if (!phy_row_valid[pc]) return;
    for (int port = port0; port <= port1; port++) begin
      int col_bank = {
        phy_col_sid[port*RSD_SID_W+:RSD_SID_W],
        phy_col_bg[port*RSD_BG_W+:RSD_BG_W],
        phy_col_ba[port*RSD_BA_W+:RSD_BA_W]
      };
      if (!phy_col_valid[port]) continue;
      if (row_cmd == RSD_CMD_ACT || row_cmd == RSD_CMD_PRE || row_cmd == RSD_CMD_REFPB) begin
        if (row_bank == col_bank)
          rsd_tb_pkg::fail(
              "phy", $sformatf(
              "PC%0d column on port %0d shares a clock with a row command to its bank", pc, port));
      end else begin
        rsd_tb_pkg::fail("phy", $sformatf(
                         "PC%0d column command on port %0d shares a clock with row command %0d",
                         pc,
                         port,
                         row_cmd
                         ));
      end
    end
  endfunction

  function automatic void take_commands();
    read_owed_t reads;
    bit any_read = 0;
    reads.clock = clock + read_latency;
    reads.valid = '0;
    for (int port = 0; port < NUM_COL_PORTS; port++) reads.data[port] = '0;

    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      same_clock_rules(pc);
      if (phy_row_valid[pc])
        dev_row(pc, edge_time, phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W],
                phy_row_sid[pc*RSD_SID_W+:RSD_SID_W], phy_row_bg[pc*RSD_BG_W+:RSD_BG_W],
                phy_row_ba[pc*RSD_BA_W+:RSD_BA_W], phy_row_row[pc*ROW_W+:ROW_W],
                phy_row_mr[pc*RSD_MR_NUM_W+:RSD_MR_NUM_W],
                phy_row_value[pc*RSD_MR_VALUE_W+:RSD_MR_VALUE_W]);
      for (int slot = 0; slot < RSD_NUM_SLOTS; slot++) begin
        int port = pc * RSD_NUM_SLOTS + slot;
        int key;
        if (!phy_col_valid[port]) continue;
        key = dev_col(
            pc,
            edge_time + slot * RSD_SLOT_PS,
            phy_col_write[port],
            phy_col_ap[port],
            phy_col_sid[port*RSD_SID_W+:RSD_SID_W],
            phy_col_bg[port*RSD_BG_W+:RSD_BG_W],
            phy_col_ba[port*RSD_BA_W+:RSD_BA_W],
            phy_col_col[port*RSD_COL_W+:RSD_COL_W]
        );
        if (phy_col_write[port]) begin
          writes_owed.push_back('{clock: clock + RSD_PHY_WDATA_LAT, port: port, key: key});
        end else begin
          reads.valid[port] = 1;
          reads.data[port] = dev_read(pc, key);
          any_read = 1;
        end
      end
    end
    if (any_read) reads_owed.push_back(reads);
  endfunction

  function automatic bit write_clock_on_port(longint at, int port);
    foreach (writes_owed[i])
    if (writes_owed[i].clock == at && writes_owed[i].port == port) return 1;
    return 0;
  endfunction

  function automatic void take_write_data();
    logic [NUM_COL_PORTS-1:0] expected = '0;
    int keys[NUM_COL_PORTS];
    write_owed_t rest[$];
    foreach (writes_owed[i]) begin
      if (writes_owed[i].clock == clock) begin
        expected[writes_owed[i].port] = 1;
        keys[writes_owed[i].port] = writes_owed[i].key;
      end else if (writes_owed[i].clock > clock) begin
        rest.push_back(writes_owed[i]);
      end
    end

    for (int port = 0; port < NUM_COL_PORTS; port++) begin
      if (expected[port] && phy_wdata_valid[port]) begin
        dev_write(port / RSD_NUM_SLOTS, keys[port], phy_wdata[port*RSD_COL_DATA_W+:RSD_COL_DATA_W]);
      end else if (expected[port]) begin
        rsd_tb_pkg::fail("phy", $sformatf(
                         "write data missing on port %0d for the WR of clock %0d",
                         port,
                         clock - RSD_PHY_WDATA_LAT
                         ));
      end else if (phy_wdata_valid[port]) begin
        if (write_clock_on_port(clock + 1, port))
          rsd_tb_pkg::fail("phy", $sformatf(
                           "write data early on port %0d (WR of clock %0d)", port, clock - 1));
        else rsd_tb_pkg::fail("phy", $sformatf("spurious or late write data on port %0d", port));
      end
    end
    writes_owed = rest;
  endfunction

  function automatic void drive_read_data();
    phy_rdata_valid <= '0;
    if (reads_owed.size() != 0 && reads_owed[0].clock <= clock + 1) begin
      phy_rdata_valid <= reads_owed[0].valid;
      for (int port = 0; port < NUM_COL_PORTS; port++)
      phy_rdata[port*RSD_COL_DATA_W+:RSD_COL_DATA_W] <= reads_owed[0].data[port];
      reads_owed.pop_front();
    end
  endfunction

  // UPDATE HANDSHAKES
  // The acknowledge bound of the specification holds with the default timing set, and with any set in which
  // tRAS, tRP, WR to PRE, tRFCpb, tRFCab and tRREFD are no longer and tREFI is no shorter. The device models hold
  // the limits that the test programmed.
  function automatic longint device_limit_ps(int pc, int index);
    return (pc == 0) ? g_pc[0].u_dev.device.limit_ps[index] : g_pc[1].u_dev.device.limit_ps[index];
  endfunction

  function automatic bit update_bound_applies();
    int no_longer[6] = '{
        rsd_dev_pkg::T_RAS,
        rsd_dev_pkg::T_RP,
        rsd_dev_pkg::T_WR2PRE,
        rsd_dev_pkg::T_RFCPB,
        rsd_dev_pkg::T_RFCAB,
        rsd_dev_pkg::T_RREFD
    };
    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      foreach (no_longer[n])
      if (device_limit_ps(pc, no_longer[n]) > rsd_dev_pkg::DEFAULT_PS[no_longer[n]]) return 0;
      if (device_limit_ps(pc, rsd_dev_pkg::T_REFI) < rsd_dev_pkg::DEFAULT_PS[rsd_dev_pkg::T_REFI]) return 0;
    end
    return 1;
  endfunction

  // Every REFpb and REFab with the debt of its bank before the command, kept long enough for any window
  function automatic void log_refresh();
    longint now = longint'($time);
    while (refresh_log.size() != 0 && refresh_log[0].at < now - REFRESH_LOG_PS) void'(refresh_log.pop_front());
    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      int cmd = phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W];
      int bank = row_slot_bank(pc);
      if (!phy_row_valid[pc] || (cmd != RSD_CMD_REFPB && cmd != RSD_CMD_REFAB)) continue;
      refresh_log.push_back('{
          at: now,
          pc: pc,
          all_bank: cmd == RSD_CMD_REFAB,
          bank: bank,
          forced: cmd == RSD_CMD_REFPB && refresh_debt(pc, bank) >= DEBT_FORCED
      });
    end
  endfunction

  // Terms of one PC over the clocks sampled from first_edge up to the current edge. A REFab costs tRFCab
  // of the default set, a forced REFpb a PRE and itself, and each forced REFpb past the first of the bank
  // with the most tRFCpb of the default set. An unforced REFpb is left out, because only forced refresh goes
  // out in the window apart from the one that the specification counts in the 96 clocks. The carry (W) runs
  // from the first clock to the end of the programmed tRFCab of a REFab issued before it.
  function automatic bound_terms_t bound_terms(int pc, longint first_edge);
    bound_terms_t terms = '{default: 0};
    int per_bank[int];
    longint now = longint'($time);
    longint last_refab = -1;
    foreach (refresh_log[i]) begin
      if (refresh_log[i].pc != pc || refresh_log[i].at >= now) continue;
      if (refresh_log[i].at < first_edge) begin
        if (refresh_log[i].all_bank) last_refab = refresh_log[i].at;
      end else if (refresh_log[i].all_bank) begin
        terms.refabs++;
      end else if (refresh_log[i].forced) begin
        int bank = refresh_log[i].bank;
        per_bank[bank] = per_bank.exists(bank) ? per_bank[bank] + 1 : 1;
        terms.forced_refpbs++;
        if (per_bank[bank] > terms.most_to_one_bank) terms.most_to_one_bank = per_bank[bank];
      end
    end
    if (terms.most_to_one_bank == 0) terms.most_to_one_bank = 1;
    if (last_refab >= 0) begin
      longint run_clocks = (device_limit_ps(pc, rsd_dev_pkg::T_RFCAB) + RSD_CLOCK_PS - 1) / RSD_CLOCK_PS;
      longint carry = (last_refab - first_edge) / RSD_CLOCK_PS + run_clocks;
      if (carry > 0) terms.refab_carry = int'(carry);
    end
    terms.clocks = REFAB_CLOCKS * terms.refabs + REFPB_CLOCKS * terms.forced_refpbs +
        REFPB_REPEAT_CLOCKS * (terms.most_to_one_bank - 1) + terms.refab_carry;
    return terms;
  endfunction

  function automatic int update_bound_since(longint first_edge);
    int refresh = 0;
    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      bound_terms_t terms = bound_terms(pc, first_edge);
      if (terms.clocks > refresh) refresh = terms.clocks;
    end
    return RSD_UPDATE_ACK_MAX + refresh;
  endfunction

  function automatic string bound_terms_text(longint first_edge);
    string text = "";
    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      bound_terms_t terms = bound_terms(pc, first_edge);
      text = {
        text,
        $sformatf(
            "%sPC%0d A %0d B %0d K %0d W %0d (%0d clocks)",
            (pc == 0) ? "" : ", ",
            pc,
            terms.refabs,
            terms.forced_refpbs,
            terms.most_to_one_bank,
            terms.refab_carry,
            terms.clocks
        )
      };
    end
    return text;
  endfunction

  // An ack, or the rise of ctrl_update_req, seen latency clocks after the first clock of its bound. Both
  // the per-PC bound and the fixed figure of the bank count apply. The runner calls this for
  // ctrl_update_req with the due clock, which only it can count from the registers.
  function automatic void check_update_bound(string what, int latency);
    longint first_edge = longint'($time) - longint'(latency) * RSD_CLOCK_PS;
    longint first_clock = longint'(rsd_tb_pkg::cycle) - latency;
    int bound;
    string terms;
    if (!update_bound_applies()) begin
      rsd_tb_pkg::note("phy", $sformatf(
                       "%s %0d clocks after clock %0d, not checked: timing registers outside the acknowledge bound's set",
                       what,
                       latency,
                       first_clock
                       ));
      return;
    end
    bound = update_bound_since(first_edge);
    terms = bound_terms_text(first_edge);
    if (latency > bound)
      rsd_tb_pkg::fail("phy", $sformatf(
                       "%s in clock %0d, %0d clocks after clock r = %0d, per-PC bound %0d: %s",
                       what,
                       rsd_tb_pkg::cycle,
                       latency,
                       first_clock,
                       bound,
                       terms
                       ));
    if (latency <= bound && latency <= UPDATE_ACK_LIMIT)
      rsd_tb_pkg::note("phy", $sformatf(
                       "%s %0d clocks after clock r = %0d, per-PC bound %0d: %s",
                       what,
                       latency,
                       first_clock,
                       bound,
                       terms
                       ));
    if (latency > UPDATE_ACK_LIMIT)
      rsd_tb_pkg::fail("phy", $sformatf(
                       "%s in clock %0d, %0d clocks after clock r = %0d, fixed bound %0d: %s",
                       what,
                       rsd_tb_pkg::cycle,
                       latency,
                       first_clock,
                       UPDATE_ACK_LIMIT,
                       terms
                       ));
  endfunction

  function automatic void clear_update_counts();
    update_unforced = '{default: 0};
  endfunction

  // Debts of the device models when an update request rises, which tells a test whether owed banks met a
  // forced one in the quiesce
  function automatic void note_owed_banks();
    for (int pc = 0; pc < RSD_NUM_PC; pc++) begin
      int owed = 0;
      int forced = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refresh_debt(pc, bank) >= DEBT_FORCED) forced++;
        else if (refresh_debt(pc, bank) >= 1) owed++;
      end
      if (forced > 0 && owed > update_owed_max) update_owed_max = owed;
    end
  endfunction

  // The request and ack are sampled like every other port, so the clock of the request drop may still show
  // the ack set, and the clock after it must not. A request that meets ctrl_update_req set before its ack
  // restarts its bound in the clock after ctrl_update_req drops. That includes one raised in the controller
  // quiesce unless QUIESCE_SERVES_PHY.
  function automatic void update_checks();
    if (phy_update_req && !prev_update_req) begin
      update_after_ctrl = ctrl_update_req || !QUIESCE_SERVES_PHY;
      note_owed_banks();
    end
    if (phy_update_req) begin
      if (!update_acked && ctrl_update_req && update_after_ctrl) begin
        update_wait = 0;
        clear_update_counts();
      end else if (!update_acked && phy_update_ack) begin
        update_acked = 1;
        check_update_bound("phy_update_ack", update_wait);
        if (update_wait > update_wait_max) update_wait_max = update_wait;
        foreach (update_unforced[pc])
        if (update_unforced[pc] > update_unforced_max) update_unforced_max = update_unforced[pc];
        if (writes_owed.size() != 0 || reads_owed.size() != 0)
          rsd_tb_pkg::fail("phy", "phy_update_ack while read or write data is owed");
      end else if (!update_acked) begin
        update_wait++;
        for (int pc = 0; pc < RSD_NUM_PC; pc++)
        if (phy_row_valid[pc] && phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W] == RSD_CMD_REFPB &&
            refresh_debt(pc, row_slot_bank(pc)) < DEBT_FORCED)
          update_unforced[pc]++;
        if (update_wait == UPDATE_ACK_LIMIT + 1 && update_bound_applies())
          rsd_tb_pkg::fail("phy", $sformatf(
                           "no phy_update_ack by clock %0d, %0d clocks after clock r = %0d, fixed bound %0d: %s",
                           rsd_tb_pkg::cycle,
                           UPDATE_ACK_LIMIT,
                           longint'(rsd_tb_pkg::cycle) - UPDATE_ACK_LIMIT,
                           UPDATE_ACK_LIMIT,
                           bound_terms_text(
                               longint'($time) - longint'(UPDATE_ACK_LIMIT) * RSD_CLOCK_PS
                           )
                           ));
      end else if (!phy_update_ack) begin
        rsd_tb_pkg::fail("phy", "phy_update_ack dropped while the request is held");
      end
    end else begin
      if (phy_update_ack && !prev_update_req)
        rsd_tb_pkg::fail(
            "phy",
            "phy_update_ack set without a request or past the clock after the request dropped");
      update_acked = 0;
      update_wait = 0;
      update_after_ctrl = 0;
      clear_update_counts();
    end
    prev_update_req = phy_update_req;
    if (phy_update_ack && any_command())
      rsd_tb_pkg::fail("phy", "command issued while phy_update_ack is set");

    // A self-refresh entry issues nothing while a PHY update holds the channel, so its SRE cannot
    // go out between the request and the ack either.
    for (int pc = 0; pc < RSD_NUM_PC; pc++)
    if (phy_update_req && phy_row_valid[pc] &&
        phy_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W] == RSD_CMD_SRE)
      rsd_tb_pkg::fail(
          "phy", $sformatf(
          "PC%0d SRE while phy_update_req is set, %0d clocks after the request", pc, update_wait));

    if (ctrl_update_req && !prev_ctrl_update_req && (writes_owed.size() != 0 ||
                                                     reads_owed.size() != 0))
      rsd_tb_pkg::fail("phy", "ctrl_update_req while read or write data is owed");
    if (ctrl_update_req && any_command())
      rsd_tb_pkg::fail("phy", "command issued while ctrl_update_req is set");
    if (!ctrl_update_req && prev_ctrl_update_req && !ctrl_update_ack)
      rsd_tb_pkg::fail("phy", "ctrl_update_req dropped before ctrl_update_ack");
    prev_ctrl_update_req = ctrl_update_req;
  endfunction

  // The ack is seen in clock ctrl_update_delay + 2 of the request, which must be one of its first 1 us
  // unless ctrl_update_long lets a test check the controller's update error.
  function automatic void answer_ctrl_update();
    if (ctrl_update_req && !ctrl_update_ack && ctrl_update_count == 0 && !ctrl_update_long &&
        ctrl_update_delay + 2 > UPDATE_HOLD_MAX)
      rsd_tb_pkg::fail("phy", $sformatf(
                       "ctrl_update_delay %0d acks a controller update after its first %0d clocks",
                       ctrl_update_delay,
                       UPDATE_HOLD_MAX
                       ));
    if (!ctrl_update_req) begin
      ctrl_update_ack <= 0;
      ctrl_update_count = 0;
    end else if (ctrl_update_count < ctrl_update_delay) begin
      ctrl_update_count++;
    end else begin
      ctrl_update_ack <= 1;
    end
  endfunction

  // Raise phy_update_req, wait for the ack, hold the update, and optionally move the read latency.
  // The request is cut at the specification's 1 us unless allow_long is set, which tests the
  // controller's update error.
  task automatic phy_update(input int hold_clocks, input int new_read_latency = 0,
                            input bit allow_long = 0);
    int held = 0;
    @(posedge clk);
    phy_update_req <= 1;
    @(posedge clk);
    while (!phy_update_ack && held <= UPDATE_ACK_LIMIT) begin
      @(posedge clk);
      held++;
    end
    if (!allow_long && hold_clocks > UPDATE_HOLD_MAX - held) hold_clocks = UPDATE_HOLD_MAX - held;
    repeat (hold_clocks) @(posedge clk);
    if (phy_update_ack && new_read_latency != 0) begin
      if (new_read_latency < RSD_PHY_RD_LAT_MIN || new_read_latency > RSD_PHY_RD_LAT_MAX)
        rsd_tb_pkg::fail("phy", $sformatf(
                         "read latency %0d is outside %0d to %0d",
                         new_read_latency,
                         RSD_PHY_RD_LAT_MIN,
                         RSD_PHY_RD_LAT_MAX
                         ));
      else read_latency = new_read_latency;
    end
    phy_update_req <= 0;
    repeat (2) @(posedge clk);
  endtask

  // Restart refresh accounting at READY. Refresh also starts on its own READY_CLOCKS after
  // phy_init_complete, which is when READY is set before the register block exists.
  task automatic refresh_start();
    dev_start_refresh($time);
  endtask

  // MAIN LOOP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rdata_valid   <= '0;
      phy_init_complete <= 0;
      ctrl_update_ack   <= 0;
      init_count = 0;
      last_edge = -1;
      ctrl_update_count = 0;
      prev_ctrl_update_req = 0;
      prev_update_req = 0;
      update_after_ctrl = 0;
      update_acked = 0;
      update_wait = 0;
      clear_update_counts();
      dev_stop_refresh();
      writes_owed.delete();
      reads_owed.delete();
    end else begin
      clock++;
      edge_time = (last_edge < 0) ? $time - RSD_CLOCK_PS : last_edge;
      last_edge = $time;
      if (init_count <= init_clocks + READY_CLOCKS) init_count++;
      if (init_count > init_clocks) phy_init_complete <= 1;
      if (init_count == init_clocks + READY_CLOCKS) dev_start_refresh(edge_time);
      clocks_counted++;

      dev_advance(edge_time);
      if (any_command() && !phy_init_complete)
        rsd_tb_pkg::fail("phy", "command issued before phy_init_complete");
      update_checks();
      log_refresh();
      take_commands();
      dev_end_clock(edge_time);
      take_write_data();
      drive_read_data();
      answer_ctrl_update();
    end
  end

  // SETTINGS AND COUNTERS FOR TESTS
  // The rate follows the temperature of the previous clock, so it changes from the next clock on.
  task automatic set_refresh_rate(input int rate);
    g_pc[0].u_dev.device.set_refresh_rate(rate, $time);
    g_pc[1].u_dev.device.set_refresh_rate(rate, $time);
  endtask

  task automatic set_refresh_check(input bit enable);
    g_pc[0].u_dev.device.set_refresh_check(enable);
    g_pc[1].u_dev.device.set_refresh_check(enable);
  endtask

  function automatic void clear_counters();
    clocks_counted = 0;
    g_pc[0].u_dev.device.clear_counters();
    g_pc[1].u_dev.device.clear_counters();
  endfunction

  function automatic longint unsigned clocks();
    return clocks_counted;
  endfunction

  function automatic longint unsigned reads(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_rd : g_pc[1].u_dev.device.count_rd;
  endfunction

  function automatic longint unsigned writes(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_wr : g_pc[1].u_dev.device.count_wr;
  endfunction

  function automatic longint unsigned busy_slots(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_busy : g_pc[1].u_dev.device.count_busy;
  endfunction

  function automatic longint unsigned activates(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_act : g_pc[1].u_dev.device.count_act;
  endfunction

  function automatic longint unsigned precharges(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_pre : g_pc[1].u_dev.device.count_pre;
  endfunction

  function automatic longint unsigned precharge_alls(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_prea : g_pc[1].u_dev.device.count_prea;
  endfunction

  function automatic longint unsigned auto_precharges(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_ap : g_pc[1].u_dev.device.count_ap;
  endfunction

  function automatic longint unsigned refreshes_per_bank(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_refpb : g_pc[1].u_dev.device.count_refpb;
  endfunction

  function automatic longint unsigned refreshes_all_bank(int pc);
    return (pc == 0) ? g_pc[0].u_dev.device.count_refab : g_pc[1].u_dev.device.count_refab;
  endfunction

  function automatic real utilization(int pc);
    if (clocks_counted == 0) return 0.0;
    return real'(busy_slots(pc)) / (2.0 * real'(clocks_counted));
  endfunction

  function automatic real activate_rate(int pc);
    if (clocks_counted == 0) return 0.0;
    return real'(activates(pc)) / real'(clocks_counted);
  endfunction

  function automatic column_t peek(int pc, int sid, int bg, int ba, int row, int col);
    return (pc == 0) ? g_pc[0].u_dev.device.peek(sid, bg, ba, row, col) :
        g_pc[1].u_dev.device.peek(sid, bg, ba, row, col);
  endfunction

  function automatic int refresh_debt(int pc, int bank);
    return (pc == 0) ? g_pc[0].u_dev.device.bank_debt(bank) : g_pc[1].u_dev.device.bank_debt(bank);
  endfunction

endmodule
