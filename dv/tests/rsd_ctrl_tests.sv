`timescale 1ps / 1ps

package rsd_regs_pkg;

  // CONTROL AND STATUS
  import "DPI-C" function int rsd_regs_ctrl();
  import "DPI-C" function int rsd_regs_status();
  import "DPI-C" function int rsd_regs_error();
  import "DPI-C" function int rsd_regs_error_enable();
  import "DPI-C" function int rsd_regs_decode_addr();
  import "DPI-C" function int rsd_regs_config();
  import "DPI-C" function int rsd_regs_ctrl_init_start();
  import "DPI-C" function int rsd_regs_ctrl_sr_req();
  import "DPI-C" function int rsd_regs_ctrl_policy_shift();
  import "DPI-C" function int rsd_regs_ctrl_policy_mask();
  import "DPI-C" function int rsd_regs_ctrl_counter_clear();
  import "DPI-C" function int rsd_regs_policy_closed();
  import "DPI-C" function int rsd_regs_policy_open();
  import "DPI-C" function int rsd_regs_policy_adaptive();
  import "DPI-C" function int rsd_regs_status_ready();
  import "DPI-C" function int rsd_regs_status_init_busy();
  import "DPI-C" function int rsd_regs_status_in_update();
  import "DPI-C" function int rsd_regs_status_pc_in_sr(input int pc);
  import "DPI-C" function int rsd_regs_status_rate_shift(input int pc);
  import "DPI-C" function int rsd_regs_status_rate_mask();
  import "DPI-C" function int rsd_regs_error_decode();
  import "DPI-C" function int rsd_regs_error_debt_limit();
  import "DPI-C" function int rsd_regs_error_age_cap();
  import "DPI-C" function int rsd_regs_error_update_long();
  import "DPI-C" function int rsd_regs_error_age_bound();

  // TIMING AND MAP
  import "DPI-C" function int rsd_regs_timing(input int n);
  import "DPI-C" function int rsd_regs_num_timings();
  import "DPI-C" function int rsd_regs_timing_index(input int n);
  import "DPI-C" function int rsd_regs_mask(input int n);

  // POLICY
  import "DPI-C" function int rsd_regs_temp();
  import "DPI-C" function int rsd_regs_sr_idle();
  import "DPI-C" function int rsd_regs_watermark();
  import "DPI-C" function int rsd_regs_age_cap();
  import "DPI-C" function int rsd_regs_rmw_reserve();
  import "DPI-C" function int rsd_regs_update_interval();
  import "DPI-C" function int rsd_regs_idle_close();
  import "DPI-C" function int rsd_regs_init_len();
  import "DPI-C" function int rsd_regs_temp_2x_shift();
  import "DPI-C" function int rsd_regs_temp_4x_shift();
  import "DPI-C" function int rsd_regs_temp_hyst_shift();
  import "DPI-C" function int rsd_regs_watermark_high_shift();
  import "DPI-C" function int rsd_regs_watermark_low_shift();

  // INIT TABLE
  import "DPI-C" function int rsd_regs_table(input int n);
  import "DPI-C" function int rsd_regs_table_depth();
  import "DPI-C" function int rsd_regs_table_wait(input int clocks);
  import "DPI-C" function int rsd_regs_table_mrs(input int mr, input int value);
  import "DPI-C" function int rsd_regs_table_prea();
  import "DPI-C" function int rsd_regs_table_refab();

  // COUNTERS
  import "DPI-C" function int rsd_regs_counter(input int pc, input int n);
  import "DPI-C" function int rsd_regs_num_counters();
  import "DPI-C" function int rsd_regs_counter_index(input int n);

endpackage

module rsd_ctrl_tests #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32
) ();

  import rsd_tb_pkg::*;
  import rsd_model_pkg::*;
  import rsd_regs_pkg::*;

  // Refresh stall kept by the age checker's model
  import "DPI-C" function longint rsd_age_stall(input int pc);

  localparam int INCR = 1;
  localparam int NUM_SIDS = NUM_BANKS / 16;
  localparam int NUM_PC = 2;
  localparam longint unsigned NEVER = 64'hffff_ffff_ffff_ffff;

  // SPECIFICATION FIGURES
  localparam int CLOCK_PS = 2500;
  localparam int TREFI_CLOCKS = 1560;  // 3.9 us
  localparam int ACK_BOUND = 96;  // clocks, no bank at the forced level
  localparam int REFAB_CLOCKS = 140;  // tRFCab
  localparam int ACK_BOUND_MAX = 516;
  localparam int REFPB_CLOCKS = 8;  // a PRE and a REFpb before the ack
  localparam int TRFCPB_CLOCKS = 64;
  // No PHY update ack after three REFab and two REFpb for every bank of a PC
  localparam int PHY_ACK_WATCHDOG = ACK_BOUND + 3 * REFAB_CLOCKS + 2 * TRFCPB_CLOCKS + NUM_BANKS * REFPB_CLOCKS;
  localparam int UPDATE_HOLD_MAX = 400;  // 1 us
  localparam int DEFAULT_WAIT = 149;  // tRFCab plus WR to PRE in whole clocks
  localparam int DEFAULT_TMRD_WAIT = 6;
  localparam int DEBT_LIMIT = 8;

  // Row commands on the port
  localparam int CMD_ACT = 0;
  localparam int CMD_PRE = 1;
  localparam int CMD_PREA = 2;
  localparam int CMD_REFPB = 3;
  localparam int CMD_REFAB = 4;
  localparam int CMD_MRS = 5;
  localparam int CMD_SRE = 6;
  localparam int CMD_SRX = 7;

  // Reset hash masks
  localparam logic [14:0] MASK_RESET[5] = '{15'h0421, 15'h0842, 15'h1084, 15'h2108, 15'h4210};

  // Timing registers in slots, in register order
  localparam int TIMING_RESET[20] = '{12, 12, 25, 36, 2, 4, 12, 2, 4, 10, 7, 11, 18, 128, 280, 7, 288, 12, 12, 3120};

  // HELPERS
  task automatic clocks(input int n);
    repeat (n) @(posedge tb_top.clk);
  endtask

  function automatic string cmd_name(input int cmd);
    case (cmd)
      CMD_ACT: return "ACT";
      CMD_PRE: return "PRE";
      CMD_PREA: return "PREA";
      CMD_REFPB: return "REFpb";
      CMD_REFAB: return "REFab";
      CMD_MRS: return "MRS";
      CMD_SRE: return "SRE";
      default: return "SRX";
    endcase
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // PROGRAMMED TIMINGS
  // The test keeps what it wrote to the timing registers and hands it to the device models with the write that
  // sets INIT_START, which locks them. A reset returns the registers to the timing set.
  int timing_value[20];
  bit timing_written[20];

  function automatic void forget_timings();
    for (int n = 0; n < 20; n++) begin
      timing_value[n]   = TIMING_RESET[n];
      timing_written[n] = 0;
    end
  endfunction

  initial forget_timings();
  always @(negedge tb_top.rst_n) forget_timings();

  function automatic void note_timing_write(input int offset, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] merged;
    for (int n = 0; n < 20; n++) begin
      if (offset == rsd_regs_timing(rsd_regs_timing_index(n))) begin
        merged = (32'(timing_value[n]) & ~lanes(strb)) | (data & lanes(strb));
        timing_value[n] = int'(merged & ((n == 19) ? 32'h1fff : 32'h1ff));
        timing_written[n] = 1;
      end
    end
  endfunction

  function automatic void hand_over_timings();
    tb_top.u_phy.g_pc[0].u_dev.device.default_timings();
    tb_top.u_phy.g_pc[1].u_dev.device.default_timings();
    for (int n = 0; n < 20; n++) begin
      if (!timing_written[n]) continue;
      tb_top.u_phy.g_pc[0].u_dev.device.set_timing(n, timing_value[n]);
      tb_top.u_phy.g_pc[1].u_dev.device.set_timing(n, timing_value[n]);
    end
  endfunction

  // Row-slot clocks of a limit, because row commands sit at slot 0 of their clock
  function automatic int timing_clocks(input int n);
    return (timing_value[n] + 1) / 2;
  endfunction

  // APB
  task automatic reg_write(input int offset, input logic [31:0] data, input logic [3:0] strb = 4'hf,
                           input bit expect_error = 0);
    bit slverr;
    bit starts;
    starts = (offset == rsd_regs_ctrl()) && strb[0] && (data & rsd_regs_ctrl_init_start()) != 0;
    if (starts) hand_over_timings();
    tb_top.u_apb.apb_write(12'(offset), data, strb, slverr);
    if (slverr != expect_error)
      fail("ctrl", $sformatf("write 0x%03x = %08x strobes %b: PSLVERR %0d, expected %0d", offset, data, strb,
                             slverr, expect_error));
    if (!slverr) note_timing_write(offset, data, strb);
  endtask

  task automatic reg_read(input int offset, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    tb_top.u_apb.apb_read(12'(offset), data, slverr);
    if (slverr != expect_error)
      fail("ctrl", $sformatf("read 0x%03x: PSLVERR %0d, expected %0d", offset, slverr, expect_error));
  endtask

  task automatic reg_expect(input int offset, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(offset, data);
    if (data !== expected) fail("ctrl", $sformatf("%s (0x%03x) reads %08x, expected %08x", what, offset, data, expected));
  endtask

  task automatic error_expect(input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(rsd_regs_error(), data);
    @(negedge tb_top.clk);
    if (error_mismatch(data, expected) != 0)
      fail("ctrl", $sformatf("%s reads %08x, expected %08x with AGE_BOUND from the age model %0d", what, data,
                             expected, rsd_age_bound_expected()));
  endtask

  task automatic irq_expect(input logic [31:0] errors, input logic [31:0] enable, input string what);
    logic expected;
    @(negedge tb_top.clk);
    expected = irq_expected(errors, enable);
    if (expected !== 1'bx && tb_top.irq !== expected)
      fail("ctrl", $sformatf("irq %b %s, expected %b", tb_top.irq, what, expected));
  endtask

  function automatic int rate_of(input logic [31:0] status, input int pc);
    return int'((status >> rsd_regs_status_rate_shift(pc)) & rsd_regs_status_rate_mask());
  endfunction

  // ADDRESS MAP
  // Build the address of a chunk from its place in the DRAM, under the reset masks.
  function automatic logic [31:0] chunk_address(input int sid, input int pc, input int bg, input int ba, input int row,
                                                input int chunk_col);
    logic [14:0] r;
    logic [31:0] a;
    r = 15'(row);
    a = '0;
    a[31:30] = 2'(sid);
    a[29:15] = r;
    a[12:10] = 3'(chunk_col);
    a[7] = pc[0] ^ (^(r & MASK_RESET[0]));
    a[8] = bg[0] ^ (^(r & MASK_RESET[1]));
    a[9] = bg[1] ^ (^(r & MASK_RESET[2]));
    a[13] = ba[0] ^ (^(r & MASK_RESET[3]));
    a[14] = ba[1] ^ (^(r & MASK_RESET[4]));
    return a;
  endfunction

  function automatic int bank_index(input int sid, input int bg, input int ba);
    return sid * 16 + bg * 4 + ba;
  endfunction

  // AXI TRAFFIC
  task automatic write_chunk(input int id, input logic [31:0] address);
    tb_top.u_axi.random_write(8'(id), address, 0, 7, INCR);
  endtask

  task automatic read_chunk(input int id, input logic [31:0] address);
    tb_top.u_axi.read(8'(id), address, 0, 7, INCR);
  endtask

  function automatic logic [31:0] random_chunk(input int region);
    return (32'($urandom_range(NUM_SIDS - 1)) << 30) | (32'(region) << 24) | ({$urandom} & 32'h00ff_ff80);
  endfunction

  task automatic random_traffic(input int count, input int region, input int read_pct, input int limit = 48);
    for (int i = 0; i < count; i++) begin
      logic [31:0] address = random_chunk(region);
      int length = $urandom_range(3);
      if (int'(address[11:7]) + length > 31) address[11:7] = 5'(31 - length);
      if ($urandom_range(99) < read_pct) tb_top.u_axi.read(8'($urandom_range(31)), address, length, 7, INCR);
      else tb_top.u_axi.random_write(8'($urandom_range(31)), address, length, 7, INCR, 0, $urandom_range(100, 60));
      while (tb_top.u_axi.pending() > limit) @(posedge tb_top.clk);
    end
  endtask

  task automatic wait_idle(input int timeout = 200000);
    int waited = 0;
    while ((tb_top.u_axi.pending() > 0 || rsd_model_reads_outstanding() > 0 || rsd_model_writes_outstanding() > 0)
           && waited < timeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    if (waited >= timeout)
      fail("ctrl", $sformatf("not idle after %0d clocks: %0d queued, %0d reads and %0d writes outstanding", timeout,
                             tb_top.u_axi.pending(), rsd_model_reads_outstanding(), rsd_model_writes_outstanding()));
  endtask

  task automatic require_checked(input longint minimum);
    if (rsd_model_checked_bytes() < minimum)
      fail("ctrl", $sformatf("only %0d read bytes checked, expected at least %0d", rsd_model_checked_bytes(), minimum));
    else note("ctrl", $sformatf("%0d read bytes checked", rsd_model_checked_bytes()));
  endtask

  task automatic expect_errors_clear(input logic [31:0] which, input string when);
    logic [31:0] data;
    reg_read(rsd_regs_error(), data);
    if ((data & which) != 0) fail("ctrl", $sformatf("ERROR %08x %s", data, when));
  endtask

  // PORT MONITOR
  typedef struct {
    longint unsigned clock;
    int pc;
    int cmd;
    int bank;
    int mr;
    int value;
  } row_event_t;

  row_event_t row_log[$];
  bit log_rows = 0;
  longint unsigned row_count[NUM_PC][8];
  longint unsigned column_reads[NUM_PC];
  longint unsigned column_writes[NUM_PC];
  longint unsigned row_hits[NUM_PC];
  longint unsigned direction_changes[NUM_PC];
  longint unsigned bank_refreshes[NUM_PC][64];  // REFpb of the bank plus REFab
  int last_direction[NUM_PC];
  bit fresh_row[NUM_PC][64];
  longint unsigned last_write_clock = 0;
  longint unsigned last_command_clock = 0;
  longint unsigned first_column_clock = NEVER;
  longint unsigned init_complete_clock = NEVER;
  longint unsigned axi_ready_clock = NEVER;

  // PHY-initiated updates
  bit update_open = 0;
  bit update_acked = 0;
  bit update_after_ctrl = 0;  // the bound counts from the clock after ctrl_update_req drops
  longint unsigned update_start = 0;
  int update_latency[$];
  bit prev_update_req = 0;
  longint unsigned commands_in_update = 0;

  // Controller-initiated updates
  bit prev_ctrl_req = 0;
  longint unsigned ctrl_rises[$];
  longint unsigned commands_in_ctrl_update = 0;

  // INIT_START and the AXI port
  longint unsigned init_write_clock = NEVER;  // the clock that completes the write setting INIT_START
  longint unsigned first_request_clock = NEVER;  // first AR or AW handshake after reset
  longint unsigned request_clocks[$];  // every AR and AW handshake
  longint outstanding = 0;  // AXI requests from handshake to last R beat or B
  longint outstanding_history[8];  // after each clock, by clock modulo 8
  longint unsigned last_busy_clock = 0;  // last clock that ended with a request outstanding
  longint unsigned last_column_clock[NUM_PC];

  // Self-refresh at the port
  bit sr_watch = 0;
  longint unsigned sre_clocks[NUM_PC][$];
  longint unsigned srx_clocks[NUM_PC][$];
  int sre_late = 0;  // SRE with a request outstanding D clocks before it

  // Refresh debt seen by the device model
  bit debt_watch = 0;
  int debt_max = -100;
  int debt_min = 100;

  function automatic void clear_monitor();
    row_log.delete();
    foreach (row_count[pc, cmd]) row_count[pc][cmd] = 0;
    foreach (bank_refreshes[pc, bank]) bank_refreshes[pc][bank] = 0;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      column_reads[pc] = 0;
      column_writes[pc] = 0;
      row_hits[pc] = 0;
      direction_changes[pc] = 0;
      last_direction[pc] = -1;
    end
    update_latency.delete();
    ctrl_rises.delete();
    commands_in_update = 0;
    commands_in_ctrl_update = 0;
    debt_max = -100;
    debt_min = 100;
    first_column_clock = NEVER;
  endfunction

  initial clear_monitor();


  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      init_complete_clock = NEVER;
      axi_ready_clock = NEVER;
      update_open = 0;
      update_acked = 0;
      prev_update_req = 0;
      prev_ctrl_req = 0;
      init_write_clock = NEVER;
      first_request_clock = NEVER;
      outstanding = 0;
      foreach (outstanding_history[i]) outstanding_history[i] = 0;
      for (int pc = 0; pc < NUM_PC; pc++) for (int bank = 0; bank < 64; bank++) fresh_row[pc][bank] = 0;
    end else begin
      bit any_command;

      // APB AND AXI HANDSHAKES
      if (tb_top.s_apb_psel && tb_top.s_apb_penable && tb_top.s_apb_pready && !tb_top.s_apb_pslverr &&
          tb_top.s_apb_pwrite && tb_top.s_apb_paddr == 12'(rsd_regs_ctrl()) && tb_top.s_apb_pstrb[0] &&
          (tb_top.s_apb_pwdata & rsd_regs_ctrl_init_start()) != 0 && init_write_clock == NEVER)
        init_write_clock = cycle;
      if ((tb_top.s_axi_arvalid && tb_top.s_axi_arready) || (tb_top.s_axi_awvalid && tb_top.s_axi_awready))
        if (first_request_clock == NEVER) first_request_clock = cycle;
      if ((tb_top.s_axi_arvalid && tb_top.s_axi_arready) || (tb_top.s_axi_awvalid && tb_top.s_axi_awready))
        request_clocks.push_back(cycle);
      if (request_clocks.size() > 64) void'(request_clocks.pop_front());
      outstanding += longint'(tb_top.s_axi_arvalid && tb_top.s_axi_arready) +
          longint'(tb_top.s_axi_awvalid && tb_top.s_axi_awready);
      outstanding -= longint'(tb_top.s_axi_rvalid && tb_top.s_axi_rready && tb_top.s_axi_rlast) +
          longint'(tb_top.s_axi_bvalid && tb_top.s_axi_bready);
      outstanding_history[cycle%8] = outstanding;
      if (outstanding != 0) last_busy_clock = cycle;
      if (tb_top.phy_init_complete && init_complete_clock == NEVER) init_complete_clock = cycle;
      if ((tb_top.s_axi_arready || tb_top.s_axi_awready || tb_top.s_axi_wready) && axi_ready_clock == NEVER)
        axi_ready_clock = cycle;
      any_command = (|tb_top.phy_row_valid) || (|tb_top.phy_col_valid);
      if (any_command) last_command_clock = cycle;

      // ROW SLOT
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (tb_top.phy_row_valid[pc]) begin
          row_event_t event_;
          event_.clock = cycle;
          event_.pc = pc;
          event_.cmd = int'(tb_top.phy_row_cmd[pc*3+:3]);
          event_.bank = int'({tb_top.phy_row_sid[pc*2+:2], tb_top.phy_row_bg[pc*2+:2], tb_top.phy_row_ba[pc*2+:2]});
          event_.mr = int'(tb_top.phy_row_mr[pc*4+:4]);
          event_.value = int'(tb_top.phy_row_value[pc*8+:8]);
          row_count[pc][event_.cmd]++;
          if (event_.cmd == CMD_ACT) fresh_row[pc][event_.bank] = 1;
          if (event_.cmd == CMD_REFPB) bank_refreshes[pc][event_.bank]++;
          if (event_.cmd == CMD_REFAB) for (int bank = 0; bank < 64; bank++) bank_refreshes[pc][bank]++;
          if (event_.cmd == CMD_SRE) sre_clocks[pc].push_back(cycle);
          if (event_.cmd == CMD_SRX) srx_clocks[pc].push_back(cycle);

          // Every request handshaked D = 2 clocks or more before an SRE has completed by then.
          if (event_.cmd == CMD_SRE && sr_watch && outstanding_history[(cycle-2)%8] != 0) begin
            sre_late++;
            fail("ctrl", $sformatf("PC%0d SRE with %0d requests outstanding two clocks before it", pc,
                                   outstanding_history[(cycle-2)%8]));
          end
          if (log_rows) row_log.push_back(event_);
        end
      end

      // COLUMN SLOTS
      for (int port = 0; port < 2 * NUM_PC; port++) begin
        if (tb_top.phy_col_valid[port]) begin
          int pc, bank, direction;
          pc = port / 2;
          bank = int'({tb_top.phy_col_sid[port*2+:2], tb_top.phy_col_bg[port*2+:2], tb_top.phy_col_ba[port*2+:2]});
          direction = int'(tb_top.phy_col_write[port]);
          if (first_column_clock == NEVER) first_column_clock = cycle;
          last_column_clock[pc] = cycle;
          if (direction == 1) begin
            column_writes[pc]++;
            last_write_clock = cycle;
          end else begin
            column_reads[pc]++;
          end
          if (last_direction[pc] >= 0 && last_direction[pc] != direction) direction_changes[pc]++;
          last_direction[pc] = direction;
          if (fresh_row[pc][bank]) fresh_row[pc][bank] = 0;
          else row_hits[pc]++;
        end
      end

      // PHY UPDATE
      if (tb_top.phy_update_req && !prev_update_req) begin
        if (tb_top.phy_update_ack) fail("ctrl", "phy_update_ack already set in the clock the request rises");
        update_open = 1;
        update_acked = 0;
        update_after_ctrl = tb_top.ctrl_update_req || !tb_top.u_phy.QUIESCE_SERVES_PHY;
        update_start = cycle;
      end
      // A request that meets ctrl_update_req set restarts its bound as the PHY model does
      if (update_open && !update_acked && tb_top.ctrl_update_req && update_after_ctrl) begin
        update_start = cycle + 1;
      end
      // The PHY model checks each ack against the acknowledge bound
      if (update_open && !update_acked && tb_top.phy_update_ack) begin
        int latency;
        latency = int'(cycle - update_start);
        update_acked = 1;
        update_latency.push_back(latency);
      end
      if (update_open && !update_acked && cycle - update_start == PHY_ACK_WATCHDOG + 1)
        fail("ctrl", $sformatf("no phy_update_ack within %0d clocks", PHY_ACK_WATCHDOG));
      if (!tb_top.phy_update_req && prev_update_req) update_open = 0;
      if (tb_top.phy_update_ack && any_command) begin
        commands_in_update++;
        if (commands_in_update <= 4)
          note("ctrl", $sformatf("command with phy_update_ack set: req %0d (previous %0d), row %b (%s, %s) col %b",
                                 tb_top.phy_update_req, prev_update_req, tb_top.phy_row_valid,
                                 cmd_name(int'(tb_top.phy_row_cmd[2:0])), cmd_name(int'(tb_top.phy_row_cmd[5:3])),
                                 tb_top.phy_col_valid));
      end
      if (tb_top.phy_update_ack && !tb_top.phy_update_req && !prev_update_req)
        fail("ctrl", "phy_update_ack held past the clock after the request dropped");
      prev_update_req = tb_top.phy_update_req;

      // CONTROLLER UPDATE
      if (tb_top.ctrl_update_req && !prev_ctrl_req) ctrl_rises.push_back(cycle);
      if (tb_top.ctrl_update_req && any_command) commands_in_ctrl_update++;
      prev_ctrl_req = tb_top.ctrl_update_req;

      // DEBT
      if (debt_watch && cycle % 4 == 0) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            int debt;
            debt = tb_top.u_phy.refresh_debt(pc, bank);
            if (debt > debt_max) debt_max = debt;
            if (debt < debt_min) debt_min = debt;
          end
        end
      end
    end
  end

  function automatic int ack_latency_max();
    int worst = -1;
    foreach (update_latency[i]) if (update_latency[i] > worst) worst = update_latency[i];
    return worst;
  endfunction

  function automatic void report_updates(input string what);
    int worst = ack_latency_max();
    $display("MEASURE %s updates %0d ack_latency_max %0d commands_while_acked %0d", what, update_latency.size(), worst,
             commands_in_update);
    if (commands_in_update != 0) fail("ctrl", $sformatf("%0d clocks with a command while phy_update_ack was set",
                                                        commands_in_update));
  endfunction

  function automatic void report_debt(input string what);
    $display("MEASURE %s debt_min %0d debt_max %0d", what, debt_min, debt_max);
    if (debt_max > DEBT_LIMIT || debt_min < -DEBT_LIMIT)
      fail("ctrl", $sformatf("device refresh debt reached %0d..%0d", debt_min, debt_max));
  endfunction

  // RESET AND INITIALIZATION
  longint unsigned init_start_clock;
  longint unsigned ready_clock;
  longint unsigned not_ready_clock;  // last STATUS read with READY clear

  task automatic power_on(input int phy_init_clocks = 16);
    tb_top.u_phy.init_clocks = phy_init_clocks;
    tb_top.reset_for(8);
  endtask

  // The device model starts counting refresh at READY with every bank at the forced level.
  task automatic init_and_wait(input int timeout = 20000);
    logic [31:0] data;
    int waited = 0;
    reg_read(rsd_regs_ctrl(), data);
    init_start_clock = cycle;
    reg_write(rsd_regs_ctrl(), data | rsd_regs_ctrl_init_start());
    do begin
      reg_read(rsd_regs_status(), data);
      waited += 2;
      if (!data[0]) not_ready_clock = cycle;
    end while (!(data & rsd_regs_status_ready()) && waited < timeout);
    ready_clock = cycle;
    if (!(data & rsd_regs_status_ready())) fail("ctrl", $sformatf("READY not set %0d clocks after INIT_START", timeout));
  endtask

  task automatic start(input int temperature = 45);
    tb_top.temperature = 8'(temperature);
    power_on();
    clocks(4);
    init_and_wait();
    if (temperature >= 95) tb_top.u_phy.set_refresh_rate(4);
    else if (temperature >= 85) tb_top.u_phy.set_refresh_rate(2);
  endtask

  // The reset lands between clock edges, and the testbench drops what was in flight.
  task automatic reset_async(input int clocks_low);
    #(CLOCK_PS / 4);
    tb_top.rst_n = 1'b0;
    tb_top.u_axi.flush();
    rsd_model_reset(longint'(tb_top.u_scoreboard.clock_count));
    repeat (clocks_low) @(posedge tb_top.clk);
  endtask

  task automatic release_reset();
    @(negedge tb_top.clk);
    tb_top.rst_n = 1'b1;
  endtask

  // Refresh accounting restarts when the PHY raises phy_init_complete again.
  function automatic void device_power_up();
    tb_top.u_phy.g_pc[0].u_dev.device.power_up();
    tb_top.u_phy.g_pc[1].u_dev.device.power_up();
    tb_top.u_phy.g_pc[0].u_dev.device.stop_refresh();
    tb_top.u_phy.g_pc[1].u_dev.device.stop_refresh();
  endfunction

  function automatic int device_mode_register(input int pc, input int mr);
    return (pc == 0) ? int'(tb_top.u_phy.g_pc[0].u_dev.device.mode_register(mr)) :
        int'(tb_top.u_phy.g_pc[1].u_dev.device.mode_register(mr));
  endfunction

  function automatic bit device_in_self_refresh(input int pc);
    return (pc == 0) ? tb_top.u_phy.g_pc[0].u_dev.device.in_self_refresh :
        tb_top.u_phy.g_pc[1].u_dev.device.in_self_refresh;
  endfunction

  // TABLE ENTRIES
  typedef struct {
    int kind;
    int wait_clocks;
    int mr;
    int value;
  } entry_t;

  function automatic entry_t decode_entry(input logic [31:0] word);
    entry_t e;
    e.kind = int'(word[31:30]);
    e.wait_clocks = int'(word[23:0]);
    e.mr = int'(word[11:8]);
    e.value = int'(word[7:0]);
    return e;
  endfunction

  // TABLE COMMANDS AT THE PORT
  // Every command entry goes out exactly once on each PC, in table order, in clock R + 3 plus the waits before it,
  // or later only where the timing set holds it. R is the clock in which the later PC issued the previous
  // command entry, and for the first one the first clock with phy_init_complete set that is at least two
  // clocks after the INIT_START write. READY follows the last command entry's R by 2 plus the waits after it.
  typedef struct {
    int cmd;
    int mr;
    int value;
    int waits;
  } table_command_t;

  function automatic int entry_command(input int kind);
    return (kind == 1) ? CMD_MRS : (kind == 2) ? CMD_PREA : CMD_REFAB;
  endfunction

  // Clocks that the timing set puts between an earlier table command and a later one on one PC
  function automatic int table_gap(input int earlier, input int later);
    if (earlier == CMD_REFAB) return timing_clocks(14);
    if (earlier == CMD_MRS) return timing_clocks(18);
    if (earlier == CMD_PREA && later != CMD_PREA) return timing_clocks(1);
    return 0;
  endfunction

  // Without exact, only the commands, their order and their count are checked, up to the first AXI ready.
  function automatic void check_table(input logic [31:0] words[$], input string what, input bit exact = 1);
    table_command_t expected[$];
    row_event_t seen[NUM_PC][$];
    longint unsigned reference, ready_expected, last_command = 0;
    int waits = 0;
    int mrs_count = 0;

    foreach (words[i]) begin
      entry_t e = decode_entry(words[i]);
      if (e.kind == 0) begin
        waits += (e.wait_clocks == 0) ? 1 : e.wait_clocks;
      end else begin
        expected.push_back('{cmd: entry_command(e.kind), mr: e.mr, value: e.value, waits: waits});
        if (e.kind == 1) mrs_count++;
        waits = 0;
      end
    end
    if (init_write_clock == NEVER || init_complete_clock == NEVER) begin
      fail("ctrl", {what, ": INIT_START write or phy_init_complete not seen"});
      return;
    end
    reference = (init_complete_clock > init_write_clock + 2) ? init_complete_clock : init_write_clock + 2;

    // Commands of each PC from INIT_START on
    foreach (row_log[i])
      if (row_log[i].clock >= init_write_clock) seen[row_log[i].pc].push_back(row_log[i]);

    foreach (expected[k]) begin
      longint unsigned issued[NUM_PC];
      for (int pc = 0; pc < NUM_PC; pc++) begin
        longint unsigned due = reference + 3 + expected[k].waits;
        issued[pc] = NEVER;
        if (seen[pc].size() <= k) begin
          fail("ctrl", $sformatf("%s: PC%0d issued %0d table commands, the table has %0d", what, pc, seen[pc].size(),
                                 expected.size()));
          continue;
        end
        if (seen[pc][k].cmd != expected[k].cmd ||
            (expected[k].cmd == CMD_MRS && (seen[pc][k].mr != expected[k].mr || seen[pc][k].value != expected[k].value)))
          fail("ctrl", $sformatf("%s: PC%0d table command %0d is %s MR%0d=%02x, the table has %s MR%0d=%02x", what, pc,
                                 k, cmd_name(seen[pc][k].cmd), seen[pc][k].mr, seen[pc][k].value,
                                 cmd_name(expected[k].cmd), expected[k].mr, expected[k].value));
        for (int j = 0; j < k; j++)
          if (seen[pc][j].clock + table_gap(seen[pc][j].cmd, expected[k].cmd) > due)
            due = seen[pc][j].clock + table_gap(seen[pc][j].cmd, expected[k].cmd);
        issued[pc] = seen[pc][k].clock;
        if (exact && issued[pc] != due)
          fail("ctrl", $sformatf("%s: PC%0d table command %0d (%s) at clock %0d, expected %0d (R %0d, waits %0d)", what,
                                 pc, k, cmd_name(expected[k].cmd), issued[pc], due, reference, expected[k].waits));
      end
      if (issued[0] == NEVER || issued[1] == NEVER) return;
      reference = (issued[0] > issued[1]) ? issued[0] : issued[1];
      last_command = reference;
      if (issued[0] != issued[1]) note("ctrl", $sformatf("%s: table command %0d on PC0 at %0d and PC1 at %0d", what, k,
                                                         issued[0], issued[1]));
    end

    // Nothing else before READY, and MRS only from the table
    ready_expected = exact ? reference + 2 + waits : axi_ready_clock;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int mrs_seen = 0;
      for (int i = expected.size(); i < seen[pc].size(); i++)
        if (seen[pc][i].clock < ready_expected)
          fail("ctrl", $sformatf("%s: PC%0d extra %s at clock %0d, READY due at %0d", what, pc,
                                 cmd_name(seen[pc][i].cmd), seen[pc][i].clock, ready_expected));
      foreach (seen[pc][i]) if (seen[pc][i].cmd == CMD_MRS) mrs_seen++;
      if (mrs_seen != mrs_count)
        fail("ctrl", $sformatf("%s: PC%0d issued %0d MRS, the table has %0d", what, pc, mrs_seen, mrs_count));
    end
    if (axi_ready_clock < ready_expected)
      fail("ctrl", $sformatf("%s: AXI ready at clock %0d, READY due at %0d", what, axi_ready_clock, ready_expected));
    note("ctrl", $sformatf("%s: %0d table commands, last at %0d, READY due at %0d, AXI ready at %0d", what,
                           expected.size(), last_command, ready_expected, axi_ready_clock));
  endfunction

  task automatic load_table(input logic [31:0] words[$]);
    foreach (words[i]) reg_write(rsd_regs_table(i), words[i]);
    reg_write(rsd_regs_init_len(), words.size());
  endtask

  // INIT SKEW
  // A table of REFab, PREA and MRS entries close together, run after power-up and after resets that land just
  // behind a refresh or a write of one PC, with requests waiting on the port from before INIT_START.
  task automatic test_init_skew();
    logic [31:0] words[$];
    words = '{
        rsd_regs_table_wait(149),
        rsd_regs_table_prea(),
        rsd_regs_table_refab(),
        rsd_regs_table_prea(),
        rsd_regs_table_refab(),
        rsd_regs_table_mrs(1, 8'h31),
        rsd_regs_table_refab(),
        rsd_regs_table_wait(0),
        rsd_regs_table_prea(),
        rsd_regs_table_mrs(2, 8'h32),
        rsd_regs_table_wait(3),
        rsd_regs_table_refab(),
        rsd_regs_table_refab(),
        rsd_regs_table_mrs(3, 8'h33),
        rsd_regs_table_prea(),
        rsd_regs_table_wait(1),
        rsd_regs_table_mrs(4, 8'h34),
        rsd_regs_table_mrs(5, 8'h35),
        rsd_regs_table_wait(7)
    };
    log_rows = 1;
    power_on();
    for (int round = 0; round < 5; round++) begin
      string what = $sformatf("round %0d", round);
      clocks(4);
      load_table(words);
      for (int i = 0; i < 4; i++) begin
        read_chunk(i, random_chunk(15));
        write_chunk(8 + i, random_chunk(15));
      end
      row_log.delete();
      init_and_wait();
      tb_top.u_phy.set_refresh_check(1);
      check_table(words, what, 0);
      for (int pc = 0; pc < NUM_PC; pc++)
        if (device_mode_register(pc, 3) != 8'h33)
          fail("ctrl", $sformatf("%s: PC%0d MR3 is %02x", what, pc, device_mode_register(pc, 3)));
      if (round == 4) break;

      // Reset in mid-operation, behind a refresh or a write of one PC
      fork
        forever random_traffic(100, 15, 50);
        begin
          longint unsigned mark = cycle;
          int target_pc = round % 2;
          int target_cmd = (round < 2) ? CMD_REFPB : -1;
          bit found = 0;
          clocks(300 + 200 * round);
          while (!found && cycle < mark + 20000) begin
            @(posedge tb_top.clk);
            #1;
            if (target_cmd >= 0)
              found = tb_top.phy_row_valid[target_pc] && int'(tb_top.phy_row_cmd[target_pc*3+:3]) == target_cmd;
            else found = tb_top.phy_col_valid[target_pc*2] && tb_top.phy_col_write[target_pc*2];
          end
          if (found) @(posedge tb_top.clk);
          else note("ctrl", $sformatf("%s: no target command before the reset", what));
        end
      join_any
      disable fork;

      // The controller forgets pulled-in refresh at a reset, so the five REFab of the table can take a bank the
      // device still counts as pulled in below -8. The debt check is off until READY for that reason.
      reset_async(3);
      tb_top.u_phy.set_refresh_check(0);
      release_reset();
    end
    wait_idle();
    require_checked(1000);
    log_rows = 0;
  endtask

  // INIT DEFAULT
  task automatic test_init_default();
    logic [31:0] word, status;
    logic [31:0] default_words[12];
    entry_t table_entries[$];
    longint unsigned start_clock;
    int mrs_seen = 0;
    bit busy_seen = 0;
    log_rows = 1;
    tb_top.temperature = 8'd45;

    // PHY training outlasts INIT_START, so the table must wait for it.
    power_on(300);
    clear_monitor();
    for (int n = 0; n < 12; n++) begin
      reg_read(rsd_regs_table(n), word);
      default_words[n] = word;
      table_entries.push_back(decode_entry(word));
    end
    reg_expect(rsd_regs_init_len(), 12, "INIT_LEN");
    if (table_entries[0].kind != 0 || table_entries[0].wait_clocks != DEFAULT_WAIT)
      fail("ctrl", $sformatf("default entry 0 is kind %0d wait %0d, expected a wait of %0d", table_entries[0].kind,
                             table_entries[0].wait_clocks, DEFAULT_WAIT));
    if (table_entries[1].kind != 2) fail("ctrl", "default entry 1 is not PREA");
    if (table_entries[2].kind != 0 || table_entries[2].wait_clocks != DEFAULT_TMRD_WAIT)
      fail("ctrl", $sformatf("default entry 2 is kind %0d wait %0d, expected a wait of tMRD", table_entries[2].kind,
                             table_entries[2].wait_clocks));
    for (int n = 3; n < 10; n++)
      if (table_entries[n].kind != 1 || table_entries[n].mr != n - 3)
        fail("ctrl", $sformatf("default entry %0d is kind %0d MR%0d, expected MRS MR%0d", n, table_entries[n].kind,
                               table_entries[n].mr, n - 3));
    for (int n = 10; n < 12; n++) if (table_entries[n].kind != 3) fail("ctrl", $sformatf("default entry %0d is not REFab", n));

    // Requests wait on the port from before INIT_START.
    write_chunk(3, chunk_address(0, 0, 1, 2, 77, 1));
    read_chunk(4, chunk_address(0, 1, 2, 3, 78, 2));
    init_start_clock = cycle;
    reg_write(rsd_regs_ctrl(), 32'h8 | rsd_regs_ctrl_init_start());
    start_clock = cycle;
    do begin
      reg_read(rsd_regs_status(), status);
      if (!status[0]) begin
        not_ready_clock = cycle;
        if (status & rsd_regs_status_init_busy()) busy_seen = 1;
      end
    end while (!(status & rsd_regs_status_ready()) && cycle < start_clock + 20000);
    ready_clock = cycle;
    if (!(status & rsd_regs_status_ready())) fail("ctrl", "READY not set after INIT_START");
    if (!busy_seen) fail("ctrl", "STATUS.INIT_BUSY never seen between INIT_START and READY");
    reg_expect(rsd_regs_ctrl(), 32'h9, "CTRL after INIT_START");

    note("ctrl", $sformatf("INIT_START %0d, phy_init_complete %0d, READY seen %0d, AXI ready %0d", start_clock,
                           init_complete_clock, ready_clock, axi_ready_clock));
    if (row_log.size() != 0 && row_log[0].clock < init_complete_clock)
      fail("ctrl", "command before phy_init_complete");
    if (axi_ready_clock + 1 < not_ready_clock)
      fail("ctrl", $sformatf("AXI ready at clock %0d while STATUS.READY was clear at %0d", axi_ready_clock,
                             not_ready_clock));
    if (first_column_clock < ready_clock - 4)
      fail("ctrl", $sformatf("column command at clock %0d, before READY", first_column_clock));
    begin
      logic [31:0] run[$];
      for (int n = 0; n < 12; n++) run.push_back(default_words[n]);
      check_table(run, "default table");
    end
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 3; n < 10; n++)
        if (device_mode_register(pc, table_entries[n].mr) != table_entries[n].value)
          fail("ctrl", $sformatf("PC%0d MR%0d holds %02x, table has %02x", pc, table_entries[n].mr,
                                 device_mode_register(pc, table_entries[n].mr), table_entries[n].value));
    wait_idle();
    require_checked(128);
    log_rows = 0;
  endtask

  // INIT TABLE
  task automatic test_init_table();
    entry_t table_entries[$];
    logic [31:0] words[7];
    logic [31:0] word;
    log_rows = 1;
    power_on();
    clocks(40);
    clear_monitor();
    words[0] = rsd_regs_table_wait(200);
    words[1] = rsd_regs_table_prea();
    words[2] = rsd_regs_table_wait(9);
    words[3] = rsd_regs_table_mrs(2, 8'ha5);
    words[4] = rsd_regs_table_refab();
    words[5] = rsd_regs_table_mrs(15, 8'hee);  // past INIT_LEN
    words[6] = rsd_regs_table_mrs(7, 8'h3c);
    for (int n = 0; n < 7; n++) reg_write(rsd_regs_table(n), words[n]);
    for (int n = 7; n < 12; n++) reg_write(rsd_regs_table(n), rsd_regs_table_mrs(14, 8'h11));
    reg_write(rsd_regs_init_len(), 5);
    for (int n = 0; n < 7; n++) reg_expect(rsd_regs_table(n), words[n], $sformatf("TABLE%0d", n));
    reg_expect(rsd_regs_init_len(), 5, "INIT_LEN");
    for (int n = 0; n < 5; n++) table_entries.push_back(decode_entry(words[n]));

    init_and_wait();
    begin
      logic [31:0] run[$];
      for (int n = 0; n < 5; n++) run.push_back(words[n]);
      check_table(run, "init_table");
    end
    foreach (row_log[i])
      if (row_log[i].clock <= ready_clock && row_log[i].cmd == CMD_MRS && row_log[i].mr != 2)
        fail("ctrl", $sformatf("PC%0d MRS MR%0d issued from past INIT_LEN", row_log[i].pc, row_log[i].mr));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (device_mode_register(pc, 2) != 8'ha5) fail("ctrl", $sformatf("PC%0d MR2 is %02x", pc, device_mode_register(pc, 2)));
      if (row_count[pc][CMD_REFAB] == 0) fail("ctrl", $sformatf("PC%0d issued no REFab", pc));
    end

    // Locked from INIT_START
    reg_write(rsd_regs_table(0), rsd_regs_table_wait(5), 4'hf, 1);
    reg_write(rsd_regs_init_len(), 12, 4'hf, 1);
    reg_expect(rsd_regs_table(0), words[0], "TABLE0 after a locked write");
    reg_expect(rsd_regs_init_len(), 5, "INIT_LEN after a locked write");

    random_traffic(300, 1, 50);
    wait_idle();
    require_checked(1000);
    log_rows = 0;
  endtask

  // REGISTERS
  typedef struct {
    int offset;
    logic [31:0] mask;  // writable bits
    logic [31:0] reset;
    string name;
  } register_t;

  function automatic logic [31:0] watermark_reset();
    return (32'(QUEUE_DEPTH / 4) << rsd_regs_watermark_low_shift()) | (32'(QUEUE_DEPTH * 3 / 4) << rsd_regs_watermark_high_shift());
  endfunction

  function automatic logic [31:0] config_value();
    return (32'd15 << 20) | (32'd8 << 16) | (32'(QUEUE_DEPTH) << 8) | 32'(NUM_BANKS);
  endfunction

  function automatic void locked_registers(ref register_t list[$]);
    for (int n = 0; n < rsd_regs_num_timings(); n++)
      list.push_back('{rsd_regs_timing(rsd_regs_timing_index(n)), (n == 19) ? 32'h1fff : 32'h1ff, TIMING_RESET[n],
                       $sformatf("TIMING%0d", n)});
    for (int n = 0; n < 5; n++) list.push_back('{rsd_regs_mask(n), 32'h7fff, 32'(MASK_RESET[n]), $sformatf("MASK%0d", n)});
    list.push_back('{rsd_regs_init_len(), 32'h3f, 32'd12, "INIT_LEN"});
  endfunction

  function automatic void policy_registers(ref register_t list[$]);
    list.push_back('{rsd_regs_error_enable(), 32'h1f, 32'h1f, "ERROR_ENABLE"});
    list.push_back('{rsd_regs_temp(), 32'hf_ffff, 32'h2_5f55, "TEMP"});
    list.push_back('{rsd_regs_sr_idle(), 32'hffff, 32'h0, "SR_IDLE"});
    list.push_back('{rsd_regs_watermark(), 32'h3f3f, watermark_reset(), "WATERMARK"});
    list.push_back('{rsd_regs_age_cap(), 32'h3fff, 32'd10240, "AGE_CAP"});
    list.push_back('{rsd_regs_rmw_reserve(), 32'h3f, 32'd2, "RMW_RESERVE"});
    list.push_back('{rsd_regs_update_interval(), 32'hff_ffff, 32'h0, "UPDATE_INTERVAL"});
    list.push_back('{rsd_regs_idle_close(), 32'h1ff, 32'd64, "IDLE_CLOSE"});
  endfunction

  // Ones, zeros and a walking pattern through the writable bits, then the reset value back.
  task automatic exercise(input register_t r, input bit with_zero);
    logic [31:0] patterns[$];
    patterns = '{32'hffff_ffff, 32'h5a5a_a5a5, 32'ha5a5_5a5a};
    if (with_zero) patterns.push_back(32'h0);
    foreach (patterns[i]) begin
      bit forbidden = (r.offset == rsd_regs_rmw_reserve()) && ((patterns[i] & r.mask) == 0);
      reg_write(r.offset, patterns[i], 4'hf, forbidden);
      if (!forbidden) reg_expect(r.offset, patterns[i] & r.mask, $sformatf("%s after writing %08x", r.name, patterns[i]));
    end
    reg_write(r.offset, r.reset);
    reg_expect(r.offset, r.reset, {r.name, " restored"});
  endtask

  // A value, then its complement under each strobe pattern. A lane with a clear strobe keeps the value. The value
  // is nonzero in byte 0, so RMW_RESERVE never becomes zero.
  task automatic strobe_lanes(input register_t r);
    logic [3:0] strobes[9] = '{4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b1110, 4'b1101, 4'b1011, 4'b0111};
    logic [31:0] value = 32'h9a5c_3615 & r.mask;
    foreach (strobes[i]) begin
      logic [31:0] expected = ((value & ~lanes(strobes[i])) | (~value & lanes(strobes[i]))) & r.mask;
      reg_write(r.offset, value);
      reg_write(r.offset, ~value, strobes[i]);
      reg_expect(r.offset, expected, $sformatf("%s after writing %08x with strobes %b", r.name, ~value, strobes[i]));
    end
    reg_write(r.offset, r.reset);
  endtask

  // Counters and CTRL after a CTRL write whose byte 0 is not strobed
  task automatic ctrl_without_byte0(input logic [31:0] ctrl_now, input string when);
    logic [31:0] first[NUM_PC][12], second[NUM_PC][12];
    longint unsigned sre_before = sre_clocks[0].size() + sre_clocks[1].size();
    read_counters(first);
    reg_write(rsd_regs_ctrl(), 32'hffff_ffff, 4'b1110);
    reg_expect(rsd_regs_ctrl(), ctrl_now, {"CTRL after a write without byte 0 ", when});
    clocks(300);
    read_counters(second);
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 0; n < 12; n++)
        if (second[pc][n] < first[pc][n])
          fail("ctrl", $sformatf("PC%0d counter %0d went from %0d to %0d after a CTRL write without byte 0 %s", pc, n,
                                 first[pc][n], second[pc][n], when));
    if (sre_clocks[0].size() + sre_clocks[1].size() != sre_before)
      fail("ctrl", {"SRE after a CTRL write without byte 0 ", when});
    reg_expect(rsd_regs_ctrl(), ctrl_now, {"CTRL 300 clocks after a write without byte 0 ", when});
  endtask

  task automatic test_registers();
    register_t locked[$], policy[$];
    logic [31:0] data, table_words[32];
    int unmapped[$];
    locked_registers(locked);
    policy_registers(policy);
    tb_top.temperature = 8'd45;
    power_on();
    tb_top.u_phy.set_refresh_check(0);

    // RESET VALUES
    reg_expect(rsd_regs_ctrl(), 32'h8, "CTRL");
    reg_expect(rsd_regs_status(), 32'h0, "STATUS");
    error_expect(32'h0, "ERROR");
    reg_expect(rsd_regs_decode_addr(), 32'h0, "DECODE_ADDR");
    reg_expect(rsd_regs_config(), config_value(), "CONFIG");
    foreach (locked[i]) reg_expect(locked[i].offset, locked[i].reset, {locked[i].name, " reset"});
    foreach (policy[i]) reg_expect(policy[i].offset, policy[i].reset, {policy[i].name, " reset"});
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 0; n < rsd_regs_num_counters(); n++)
        reg_expect(rsd_regs_counter(pc, rsd_regs_counter_index(n)), 32'h0, $sformatf("PC%0d counter %0d", pc, n));
    for (int n = 0; n < rsd_regs_table_depth(); n++) reg_read(rsd_regs_table(n), table_words[n]);

    // FIRST WRITES
    // Values with bit 0 set and clear, and STATUS after them, because INIT_START is bit 0 of CTRL only.
    reg_write(rsd_regs_sr_idle(), 32'h10);
    reg_expect(rsd_regs_sr_idle(), 32'h10, "SR_IDLE after the first write");
    reg_write(rsd_regs_sr_idle(), 32'h11);
    reg_expect(rsd_regs_sr_idle(), 32'h11, "SR_IDLE after a write with bit 0 set");
    reg_expect(rsd_regs_status(), 32'h0, "STATUS after a write of bit 0 outside CTRL");
    reg_write(rsd_regs_sr_idle(), 32'h20);
    reg_expect(rsd_regs_sr_idle(), 32'h20, "SR_IDLE after the third write");
    reg_write(rsd_regs_sr_idle(), 32'h0);

    // WRITABLE FIELDS BEFORE INIT_START
    foreach (locked[i]) begin
      exercise(locked[i], 1);
      if (i == 0) begin
        reg_expect(rsd_regs_ctrl(), 32'h8, {"CTRL after writes to ", locked[i].name});
        reg_expect(rsd_regs_status(), 32'h0, {"STATUS after writes to ", locked[i].name});
      end
    end
    foreach (policy[i]) exercise(policy[i], 1);
    for (int n = 0; n < rsd_regs_table_depth(); n++) begin
      reg_write(rsd_regs_table(n), 32'hffff_ffff);
      reg_expect(rsd_regs_table(n), 32'hc0ff_ffff, $sformatf("TABLE%0d all ones", n));
      reg_write(rsd_regs_table(n), 32'h0000_0000);
      reg_expect(rsd_regs_table(n), 32'h0, $sformatf("TABLE%0d zero", n));
      reg_write(rsd_regs_table(n), table_words[n]);
    end
    reg_write(rsd_regs_ctrl(), 32'(rsd_regs_policy_closed()) << rsd_regs_ctrl_policy_shift());
    reg_expect(rsd_regs_ctrl(), 32'h0, "CTRL closed page");
    reg_write(rsd_regs_ctrl(), (32'(rsd_regs_policy_open()) << rsd_regs_ctrl_policy_shift()) | rsd_regs_ctrl_counter_clear());
    reg_expect(rsd_regs_ctrl(), 32'h4, "CTRL open page, COUNTER_CLEAR reads zero");
    reg_write(rsd_regs_ctrl(), 32'(rsd_regs_policy_adaptive()) << rsd_regs_ctrl_policy_shift());
    reg_expect(rsd_regs_ctrl(), 32'h8, "CTRL adaptive");

    // BYTE STROBES
    for (int lane = 0; lane < 4; lane++) begin
      reg_write(rsd_regs_table(20), 32'h0);
      reg_write(rsd_regs_table(20), 32'h8877_6655, 4'(1 << lane));
      reg_expect(rsd_regs_table(20), 32'h8877_6655 & (32'hff << (8 * lane)) & 32'hc0ff_ffff,
                 $sformatf("TABLE20 after lane %0d", lane));
      reg_write(rsd_regs_update_interval(), 32'h0);
      reg_write(rsd_regs_update_interval(), 32'h00ab_cdef, 4'(1 << lane));
      reg_expect(rsd_regs_update_interval(), 32'h00ab_cdef & (32'hff << (8 * lane)),
                 $sformatf("UPDATE_INTERVAL after lane %0d", lane));
    end
    reg_write(rsd_regs_temp(), 32'h0001_0000, 4'b0100);
    reg_expect(rsd_regs_temp(), 32'h0001_5f55, "TEMP after a lane 2 write");
    reg_write(rsd_regs_temp(), 32'h2_5f55);
    reg_write(rsd_regs_table(20), table_words[20]);
    reg_write(rsd_regs_update_interval(), 32'h0);

    // EVERY LANE OF EVERY WRITABLE REGISTER
    foreach (locked[i]) strobe_lanes(locked[i]);
    foreach (policy[i]) strobe_lanes(policy[i]);
    for (int n = 0; n < rsd_regs_table_depth(); n++)
      strobe_lanes('{rsd_regs_table(n), 32'hc0ff_ffff, table_words[n], $sformatf("TABLE%0d", n)});

    // A CTRL write without byte 0 starts nothing and leaves the lock open.
    ctrl_without_byte0(32'h8, "before INIT_START");
    reg_expect(rsd_regs_status(), 32'h0, "STATUS after a CTRL write without byte 0");
    reg_write(rsd_regs_timing(rsd_regs_timing_index(0)), 32'd13);
    reg_expect(rsd_regs_timing(rsd_regs_timing_index(0)), 32'd13, "tRCD after a CTRL write without byte 0");
    reg_write(rsd_regs_timing(rsd_regs_timing_index(0)), 32'(TIMING_RESET[0]));

    // READ-ONLY AND UNMAPPED
    reg_write(rsd_regs_status(), 32'hffff_ffff, 4'hf, 1);
    reg_write(rsd_regs_decode_addr(), 32'hffff_ffff, 4'hf, 1);
    reg_write(rsd_regs_config(), 32'h0, 4'hf, 1);
    reg_write(rsd_regs_counter(1, rsd_regs_counter_index(0)), 32'h1234, 4'hf, 1);
    reg_expect(rsd_regs_config(), config_value(), "CONFIG after a write");
    reg_expect(rsd_regs_counter(1, 0), 32'h0, "READS after a write");
    unmapped = '{32'h018, 32'h03c, 32'h090, 32'h09c, 32'h0b4, 32'h0bc, 32'h0e0, 32'h0fc, 32'h180, 32'h1fc, 32'h230,
                 32'h23c, 32'h270, 32'h2fc, 32'h400, 32'hffc};
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, 1);
      reg_write(unmapped[i], 32'hffff_ffff, 4'hf, 1);
    end
    reg_write(rsd_regs_rmw_reserve(), 32'h0, 4'hf, 1);
    reg_expect(rsd_regs_rmw_reserve(), 32'd2, "RMW_RESERVE after a write of zero");

    // AFTER INIT_START, WITH TRAFFIC
    // Software must end the table within two refresh intervals of the reset's release, and the checks above take
    // far longer. The device's debt check is off during them, and the block and the DRAM are reset here.
    reset_async(4);
    device_power_up();
    release_reset();
    tb_top.u_phy.set_refresh_check(1);
    init_and_wait();
    reg_expect(rsd_regs_ctrl(), 32'h9, "CTRL after INIT_START");
    fork
      random_traffic(1500, 2, 55);
      begin
        foreach (locked[i]) begin
          reg_write(locked[i].offset, ~locked[i].reset & locked[i].mask, 4'hf, 1);
          reg_expect(locked[i].offset, locked[i].reset, {locked[i].name, " after a locked write"});
        end
        for (int n = 0; n < rsd_regs_table_depth(); n++) begin
          reg_write(rsd_regs_table(n), ~table_words[n], 4'hf, 1);
          reg_expect(rsd_regs_table(n), table_words[n], $sformatf("TABLE%0d after a locked write", n));
        end
        // A reserve past the queue depth would starve reads, so RMW_RESERVE only takes legal values here.
        foreach (policy[i]) begin
          if (policy[i].offset == rsd_regs_rmw_reserve()) begin
            reg_write(policy[i].offset, 32'd1);
            reg_expect(policy[i].offset, 32'd1, "RMW_RESERVE of one");
            reg_write(policy[i].offset, policy[i].reset);
          end else if (policy[i].offset != rsd_regs_sr_idle()) begin
            exercise(policy[i], 0);
          end
        end
        reg_write(rsd_regs_rmw_reserve(), 32'h0, 4'hf, 1);
        reg_write(rsd_regs_rmw_reserve(), 32'h40, 4'hf, 1);
        reg_expect(rsd_regs_rmw_reserve(), 32'd2, "RMW_RESERVE after writes of zero");
        reg_write(rsd_regs_ctrl(), 32'h0);
        reg_expect(rsd_regs_ctrl(), 32'h1, "CTRL with INIT_START kept");
        reg_write(rsd_regs_ctrl(), 32'h4);
        reg_expect(rsd_regs_ctrl(), 32'h5, "CTRL open page");
        reg_write(rsd_regs_ctrl(), 32'h9);
        foreach (unmapped[i]) reg_read(unmapped[i], data, 1);
        reg_write(rsd_regs_status(), 32'h0, 4'hf, 1);
        reg_write(rsd_regs_config(), 32'h0, 4'hf, 1);
        reg_read(rsd_regs_counter(0, 0), data);
        reg_expect(rsd_regs_config(), config_value(), "CONFIG under traffic");
      end
    join

    // CTRL without byte 0 after READY, with the counters running
    ctrl_without_byte0(32'h9, "after READY");

    // ERROR W1C AND IRQ
    // Four sticky bits: a decode error, an update held past 1 us, a request past a short age cap and
    // the cap below the service time.
    tb_top.u_axi.read(8'd9, 32'(NUM_SIDS) << 30, 0, 7, INCR);
    wait_idle();
    tb_top.u_phy.phy_update(UPDATE_HOLD_MAX + 40, 0, 1);
    reg_write(rsd_regs_age_cap(), 32'd16);
    random_traffic(200, 2, 50);
    wait_idle();
    reg_write(rsd_regs_age_cap(), 32'd10240);
    begin
      logic [31:0] sticky = rsd_regs_error_decode() | rsd_regs_error_update_long() | rsd_regs_error_age_cap() |
          rsd_regs_error_age_bound();
      logic [31:0] seen;
      reg_read(rsd_regs_error(), seen);
      if ((seen & sticky) != sticky) fail("ctrl", $sformatf("ERROR %08x, expected bits %08x set", seen, sticky));
      for (int strobes = 0; strobes < 16; strobes++) begin
        if (strobes[0]) continue;
        reg_write(rsd_regs_error(), 32'hffff_ffff, 4'(strobes));
        reg_expect(rsd_regs_error(), seen, $sformatf("ERROR after writing ones with strobes %b", 4'(strobes)));
      end
      reg_write(rsd_regs_error(), 32'h0, 4'b0001);
      reg_expect(rsd_regs_error(), seen, "ERROR after writing zero to byte 0");
      reg_write(rsd_regs_error(), rsd_regs_error_update_long() | rsd_regs_error_age_cap() | rsd_regs_error_age_bound(),
                4'b0001);
      error_expect(seen & ~(rsd_regs_error_update_long() | rsd_regs_error_age_cap() | rsd_regs_error_age_bound()),
                   "ERROR after clearing UPDATE_LONG, AGE_CAP and AGE_BOUND");
    end
    reg_read(rsd_regs_error(), data);
    if (!(data & rsd_regs_error_decode())) fail("ctrl", $sformatf("ERROR %08x after a decode error", data));
    reg_expect(rsd_regs_decode_addr(), 32'(NUM_SIDS) << 30, "DECODE_ADDR");
    clocks(2);
    if (tb_top.irq !== 1'b1) fail("ctrl", "irq low with ERROR.DECODE set and enabled");
    reg_write(rsd_regs_error_enable(), 32'h0);
    clocks(2);
    if (tb_top.irq !== 1'b0) fail("ctrl", "irq high with every error disabled");
    reg_write(rsd_regs_error(), 32'h0);
    reg_read(rsd_regs_error(), data);
    if (!(data & rsd_regs_error_decode())) fail("ctrl", "ERROR.DECODE cleared by writing zero");
    reg_write(rsd_regs_error(), rsd_regs_error_decode(), 4'h2);
    reg_read(rsd_regs_error(), data);
    if (!(data & rsd_regs_error_decode())) fail("ctrl", "ERROR.DECODE cleared by a write without its byte strobe");
    reg_write(rsd_regs_error_enable(), 32'h1f);
    clocks(2);
    if (tb_top.irq !== 1'b1) fail("ctrl", "irq low after ERROR_ENABLE set again");
    reg_write(rsd_regs_error(), rsd_regs_error_decode());
    error_expect(32'h0, "ERROR after W1C");
    clocks(2);
    irq_expect(32'h0, 32'h1f, "after the error was cleared");
    require_checked(10000);

    // PROGRAMMED TIMING SETS
    // The first set puts tRC below tRAS plus tRP and the same-group limits below their other-group partners.
    // The second has a long tRC, a tFAW that holds ACTs back and limits of 0 and 1 slot. Register order: tRCD,
    // tRP, tRAS, tRC, tRRDS, tRRDL, tFAW, tCCDL, tRTP, RD to WR, WR to RD other and same group, WR to PRE,
    // tRFCpb, tRFCab, tRREFD, tXS, tCKESR, tMRD, tREFI.
    timing_set('{20, 17, 45, 30, 5, 3, 9, 3, 9, 13, 9, 6, 25, 150, 300, 11, 300, 20, 16, 2600},
               rsd_regs_policy_closed(), "set 1");
    timing_set('{3, 5, 8, 70, 0, 1, 40, 0, 1, 2, 1, 2, 5, 60, 100, 0, 90, 2, 1, 1200}, rsd_regs_policy_open(),
               "set 2");
  endtask

  // Row conflicts on one bank of each PC, reads and writes
  task automatic conflict_stream(input int count);
    for (int i = 0; i < count; i++) begin
      logic [31:0] address = chunk_address(0, i % 2, 1, 2, 600 + (i / 2) % 4, $urandom_range(7));
      if (i % 3 == 0) write_chunk(40 + i % 8, address);
      else read_chunk(i % 8, address);
      while (tb_top.u_axi.pending() > 16) @(posedge tb_top.clk);
    end
  endtask

  // A reset, a timing set written before INIT_START, traffic under the given row policy and one self-refresh.
  // The device models check every limit at the value the test wrote.
  task automatic timing_set(input int values[20], input int policy, input string what);
    longint checked_before;
    wait_idle();
    reset_async(4);
    release_reset();
    for (int n = 0; n < 20; n++) reg_write(rsd_regs_timing(rsd_regs_timing_index(n)), values[n]);
    for (int n = 0; n < 20; n++)
      reg_expect(rsd_regs_timing(rsd_regs_timing_index(n)), values[n], $sformatf("%s timing %0d", what, n));
    reg_write(rsd_regs_ctrl(), 32'(policy) << rsd_regs_ctrl_policy_shift());
    init_and_wait();
    checked_before = rsd_model_checked_bytes();
    fork
      random_traffic(600, 14, 50);
      conflict_stream(300);
    join
    wait_idle();
    reg_write(rsd_regs_ctrl(), (32'(policy) << rsd_regs_ctrl_policy_shift()) | 32'h1 | rsd_regs_ctrl_sr_req());
    wait_self_refresh(1, 20000, {what, " SR_REQ"});
    clocks(100);
    reg_write(rsd_regs_ctrl(), (32'(policy) << rsd_regs_ctrl_policy_shift()) | 32'h1);
    wait_self_refresh(0, 5000, {what, " SR_REQ cleared"});
    random_traffic(200, 14, 50);
    conflict_stream(60);
    wait_idle();
    expect_errors_clear(rsd_regs_error_debt_limit(), {"after timing ", what});
    if (rsd_model_checked_bytes() < checked_before + 20000)
      fail("ctrl", $sformatf("%s: only %0d read bytes checked", what, rsd_model_checked_bytes() - checked_before));
    note("ctrl", $sformatf("%s: %0d read bytes checked", what, rsd_model_checked_bytes() - checked_before));
  endtask

  // PHY UPDATE
  // Drive phy_update_req directly so that requests can follow each other with a one-clock gap. Each update is
  // held total_clocks from its rise, inside the specification's 1 us.
  task automatic update_train(input int count, input int total_clocks, input bit one_clock_gap);
    int held;
    @(posedge tb_top.clk);
    for (int k = 0; k < count; k++) begin
      tb_top.u_phy.phy_update_req <= 1'b1;
      held = 0;
      do begin
        @(posedge tb_top.clk);
        held++;
      end while (!tb_top.phy_update_ack && held <= PHY_ACK_WATCHDOG + 4);
      while (held < total_clocks) begin
        @(posedge tb_top.clk);
        held++;
      end
      tb_top.u_phy.phy_update_req <= 1'b0;
      @(posedge tb_top.clk);
      if (!one_clock_gap) clocks(2);
    end
  endtask

  task automatic test_update_phy();
    logic [31:0] written[$];

    // BACK TO BACK AT 4X
    // At READY every bank sits at the forced level, which is the worst start for a train of updates.
    start(96);
    debt_watch = 1;
    clear_monitor();
    fork
      random_traffic(3000, 3, 60);
      update_train(6, UPDATE_HOLD_MAX - 3, 1);
    join
    wait_idle();
    report_updates("update_phy_4x");
    report_debt("update_phy_4x");
    foreach (update_latency[i])
      $display("MEASURE update_phy_4x ack %0d latency %0d", i, update_latency[i]);
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_update_long() | rsd_regs_error_age_cap(),
                        "after back-to-back updates at 4x");

    // UPDATES DURING A WRITE DRAIN
    tb_top.temperature = 8'd45;
    clocks(4);
    tb_top.u_phy.set_refresh_rate(1);
    clear_monitor();
    for (int round = 0; round < 16; round++) begin
      longint unsigned drain_start = cycle;
      longint unsigned b_target = tb_top.u_axi.b_count + 56;
      written.delete();
      for (int i = 0; i < 56; i++) begin
        logic [31:0] address = random_chunk(4) & 32'hc00f_ff80;
        write_chunk(32 + (i % 16), address);
        written.push_back(address);
      end
      for (int i = 0; i < 8; i++) read_chunk(i, random_chunk(4) & 32'hc00f_ff80);
      while (last_write_clock <= drain_start && cycle < drain_start + 5000) @(posedge tb_top.clk);
      if (last_write_clock <= drain_start) fail("ctrl", $sformatf("round %0d: no WR on the port", round));
      clocks($urandom_range(12));
      tb_top.u_phy.phy_update($urandom_range(20, 300), (round % 2) ? $urandom_range(4, 24) : 0);

      // Reads issued after every B must see the newest write.
      while (tb_top.u_axi.b_count < b_target && cycle < drain_start + 20000) @(posedge tb_top.clk);
      foreach (written[i]) read_chunk(64 + (i % 16), written[i]);
      if (round % 4 == 3) wait_idle();
    end
    wait_idle();
    report_updates("update_phy_drain");
    if (update_latency.size() != 16) fail("ctrl", $sformatf("%0d acknowledged updates, expected 16", update_latency.size()));
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_update_long() | rsd_regs_error_age_cap(),
                        "after updates during write drains");
    debt_watch = 0;
    require_checked(16 * 56 * 128);
  endtask

  // CONTROLLER UPDATE
  task automatic test_update_ctrl();
    int interval = 3000;
    logic [31:0] status;
    int expected_min;
    longint unsigned window_start, window_end;
    start();
    tb_top.u_phy.ctrl_update_delay = 40;
    clear_monitor();
    reg_write(rsd_regs_update_interval(), interval);
    window_start = cycle;
    fork
      random_traffic(4000, 5, 60);
      begin
        // STATUS.IN_UPDATE while the request waits for its ack
        wait (tb_top.ctrl_update_req === 1'b1);
        clocks(2);
        reg_read(rsd_regs_status(), status);
        if (!(status & rsd_regs_status_in_update())) fail("ctrl", $sformatf("STATUS %08x during a controller update", status));
      end
    join
    wait_idle();
    clocks(2 * interval);
    window_end = cycle;
    reg_write(rsd_regs_update_interval(), 0);
    clocks(100);
    begin
      int count = ctrl_rises.size();
      int gap_min = 1 << 30, gap_max = 0;
      for (int i = 1; i < ctrl_rises.size(); i++) begin
        int gap = int'(ctrl_rises[i] - ctrl_rises[i-1]);
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
      end
      $display("MEASURE update_ctrl requests %0d gap_min %0d gap_max %0d commands_while_requested %0d", count, gap_min,
               gap_max, commands_in_ctrl_update);
      expected_min = int'((window_end - window_start) / (interval + ACK_BOUND_MAX + 40 + 64));
      if (count < expected_min)
        fail("ctrl", $sformatf("%0d controller updates in %0d clocks with UPDATE_INTERVAL %0d, expected at least %0d",
                               count, window_end - window_start, interval, expected_min));
      if (count > 1 && gap_min < interval - ACK_BOUND_MAX)
        fail("ctrl", $sformatf("controller updates %0d clocks apart, UPDATE_INTERVAL is %0d", gap_min, interval));
      if (commands_in_ctrl_update != 0)
        fail("ctrl", $sformatf("%0d clocks with a command while ctrl_update_req was set", commands_in_ctrl_update));
    end
    begin
      int rises_before = ctrl_rises.size();
      clocks(3 * interval);
      if (ctrl_rises.size() != rises_before) fail("ctrl", "controller update after UPDATE_INTERVAL was cleared");
    end
    require_checked(50000);
  endtask

  // REFRESH HOT
  function automatic int next_rate(input int temperature, input int previous);
    int up = (temperature >= 95) ? 2 : (temperature >= 85) ? 1 : 0;
    if (up >= previous) return up;
    if (previous == 2 && temperature < 93) return (temperature >= 83) ? 1 : 0;
    if (previous == 1 && temperature < 83) return 0;
    return previous;
  endfunction

  // Row-hit streams on a few banks of each pseudo-channel, with writes mixed in.
  task automatic hit_streams(input int count, input int hot_rows);
    for (int i = 0; i < count; i++) begin
      int stream = i % hot_rows;
      logic [31:0] address = chunk_address(stream % NUM_SIDS, stream % 2, (stream / 2) % 4, stream % 4,
                                           100 + stream, $urandom_range(7));
      if ($urandom_range(9) < 7) read_chunk(stream % 8, address);
      else write_chunk(8 + stream % 8, address);
      if ($urandom_range(15) == 0) random_traffic(1, 6, 50);
      while (tb_top.u_axi.pending() > 40) @(posedge tb_top.clk);
    end
  endtask

  task automatic test_refresh_hot();
    int steps[$] = '{84, 85, 90, 95, 96, 94, 92, 84, 82, 86, 97, 80};
    int rate = 0;
    int dwell;
    logic [31:0] status;
    if (!$value$plusargs("DWELL=%d", dwell)) dwell = 5000;
    start();
    debt_watch = 1;
    clear_monitor();
    fork
      begin : traffic
        forever hit_streams(64, 8);
      end
      begin
        foreach (steps[i]) begin
          rate = next_rate(steps[i], rate);
          tb_top.temperature = 8'(steps[i]);
          tb_top.u_phy.set_refresh_rate(1 << rate);
          clocks(16);
          reg_read(rsd_regs_status(), status);
          for (int pc = 0; pc < NUM_PC; pc++)
            if (rate_of(status, pc) != rate)
              fail("ctrl", $sformatf("at %0d C PC%0d rate field is %0d, expected %0d", steps[i], pc, rate_of(status, pc),
                                     rate));
          clocks(dwell);
          $display("MEASURE refresh_hot %0d C rate %0d debt %0d..%0d", steps[i], rate, debt_min, debt_max);
        end
      end
    join_any
    disable fork;
    wait_idle();
    report_debt("refresh_hot");
    $display("MEASURE refresh_hot refpb %0d/%0d refab %0d/%0d", row_count[0][CMD_REFPB], row_count[1][CMD_REFPB],
             row_count[0][CMD_REFAB], row_count[1][CMD_REFAB]);
    report_stall("refresh_hot");
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_age_cap(), "after the temperature steps");
    debt_watch = 0;
    require_checked(100000);
  endtask

  // Clocks in which a bank with a waiting request was in tRFCpb of a REFpb
  function automatic void report_stall(input string what);
    $display("MEASURE %s refresh_stall_clocks PC0 %0d PC1 %0d", what, rsd_age_stall(0), rsd_age_stall(1));
  endfunction

  // AGE BOUND UNDER UPDATES, SELF-REFRESH AND TIMING SETS
  // Random traffic with idle gaps runs in three phases: the reset timing set at 45 C, a drawn timing set under
  // a drawn row policy, and the reset set at 96 C (4x refresh). PHY updates with drawn holds and read
  // latencies, controller updates every UPDATE_INTERVAL, SR_REQ pulses and the SR_IDLE timeout come and go
  // throughout. The age checker fails the run on any wait that reaches the cap.
  int age_phase_done;

  task automatic age_phy_updates();
    while (!age_phase_done) begin
      clocks($urandom_range(300, 3000));
      if (age_phase_done) break;
      tb_top.u_phy.phy_update($urandom_range(10, UPDATE_HOLD_MAX), $urandom_range(3) == 0 ? $urandom_range(4, 24) : 0);
    end
  endtask

  task automatic age_traffic(input int bursts, input logic [31:0] ctrl);
    for (int b = 0; b < bursts; b++) begin
      random_traffic($urandom_range(20, 200), 11, 60, 96);
      case ($urandom_range(5))
        0: begin
          // past SR_IDLE, so both PCs enter
          wait_idle();
          clocks($urandom_range(600, 3000));
        end
        1: begin
          reg_write(rsd_regs_ctrl(), ctrl | rsd_regs_ctrl_sr_req());
          clocks($urandom_range(50, 2500));
          reg_write(rsd_regs_ctrl(), ctrl);
        end
        2: clocks($urandom_range(10, 300));
        default: ;
      endcase
    end
    age_phase_done = 1;
  endtask

  task automatic age_phase(input int bursts, input logic [31:0] ctrl, input string what);
    longint unsigned sre_before[NUM_PC];
    int phy_before = update_latency.size();
    int ctrl_before = ctrl_rises.size();
    foreach (sre_before[pc]) sre_before[pc] = row_count[pc][CMD_SRE];
    reg_write(rsd_regs_sr_idle(), $urandom_range(200, 500));
    reg_write(rsd_regs_update_interval(), $urandom_range(3000, 8000));
    tb_top.u_phy.ctrl_update_delay = $urandom_range(1, 40);
    age_phase_done = 0;
    fork
      age_traffic(bursts, ctrl);
      age_phy_updates();
    join
    wait_idle();
    reg_write(rsd_regs_update_interval(), 0);
    reg_write(rsd_regs_sr_idle(), 0);
    reg_write(rsd_regs_ctrl(), ctrl);
    wait_self_refresh(0, 5000, {what, " end"});
    $display("MEASURE age_random %s SRE %0d/%0d phy_updates %0d ctrl_updates %0d", what,
             row_count[0][CMD_SRE] - sre_before[0], row_count[1][CMD_SRE] - sre_before[1],
             update_latency.size() - phy_before, ctrl_rises.size() - ctrl_before);
    for (int pc = 0; pc < NUM_PC; pc++)
      if (row_count[pc][CMD_SRE] == sre_before[pc]) fail("ctrl", $sformatf("%s: PC%0d never entered self-refresh", what, pc));
    if (update_latency.size() == phy_before) fail("ctrl", $sformatf("%s: no PHY update was acknowledged", what));
    if (ctrl_rises.size() == ctrl_before) fail("ctrl", $sformatf("%s: no controller update", what));
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_age_cap(), {"after ", what});
  endtask

  task automatic test_age_random();
    int values[20];
    int policy;
    logic [31:0] ctrl;
    start();
    clear_monitor();
    age_phase(40, 32'h9, "reset timing set");

    // Every limit is drawn between half its reset value and the reset value, and tREFI between its reset value
    // and half as much again, so refresh comes no more often than in the set the service time was derived for.
    foreach (values[n]) values[n] = $urandom_range(TIMING_RESET[n], (TIMING_RESET[n] + 1) / 2);
    values[19] = $urandom_range(TIMING_RESET[19], TIMING_RESET[19] * 3 / 2);
    policy = $urandom_range(2);
    ctrl = (32'(policy) << rsd_regs_ctrl_policy_shift()) | 32'h1;
    note("ctrl", $sformatf("age_random timing set %p policy %0d", values, policy));
    wait_idle();
    reset_async(4);
    release_reset();
    for (int n = 0; n < 20; n++) reg_write(rsd_regs_timing(rsd_regs_timing_index(n)), values[n]);
    reg_write(rsd_regs_ctrl(), 32'(policy) << rsd_regs_ctrl_policy_shift());
    init_and_wait();
    age_phase(40, ctrl, "drawn timing set");

    wait_idle();
    reset_async(4);
    tb_top.temperature = 8'd96;
    release_reset();
    init_and_wait();
    tb_top.u_phy.set_refresh_rate(4);
    age_phase(40, 32'h9, "4x refresh");
    require_checked(50000);
  endtask

  // REFRESH RATE STEP
  // Open-page row hits on every bank of both PCs keep the rows open, so refresh is postponed until it is forced.
  // The sensor steps from 1x to 4x late in an interval, when the banks sit just below the forced level, which
  // gives one tick at once. The device models count the debt from the commands and the tick rule, and check
  // that each REFpb goes to the bank of highest debt among those that could take one.
  function automatic logic [31:0] bank_row_chunk(input int pc, input int bank, input int chunk_col);
    return chunk_address(bank / 16, pc, (bank / 4) % 4, bank % 4, 700 + bank, chunk_col);
  endfunction

  task automatic every_bank_hits();
    int k = 0;
    forever begin
      int pc = k % 2;
      int bank = (k / 2) % NUM_BANKS;
      logic [31:0] address = bank_row_chunk(pc, bank, $urandom_range(7));
      if ($urandom_range(9) < 8) read_chunk(k % 16, address);
      else write_chunk(16 + k % 16, address);
      k++;
      while (tb_top.u_axi.pending() > 32) @(posedge tb_top.clk);
    end
  endtask

  function automatic int device_clocks_to_tick(input int pc);
    return (pc == 0) ? int'(tb_top.u_phy.g_pc[0].u_dev.device.clocks_to_tick($time)) :
        int'(tb_top.u_phy.g_pc[1].u_dev.device.clocks_to_tick($time));
  endfunction

  function automatic void order_check(input bit enable);
    tb_top.u_phy.g_pc[0].u_dev.device.order_check = enable;
    tb_top.u_phy.g_pc[1].u_dev.device.order_check = enable;
  endfunction

  function automatic longint unsigned orders_checked();
    return tb_top.u_phy.g_pc[0].u_dev.device.order_checked + tb_top.u_phy.g_pc[1].u_dev.device.order_checked;
  endfunction

  // Step the sensor when the device's interval has at most margin clocks to run.
  task automatic late_step(input int temperature, input int rate, input int margin, input string what);
    logic [31:0] status;
    int waited = 0;
    while (device_clocks_to_tick(0) > margin && waited < 20000) begin
      @(posedge tb_top.clk);
      waited++;
    end
    $display("MEASURE refresh_step %s at %0d clocks before the tick, debt %0d..%0d", what, device_clocks_to_tick(0),
             debt_min, debt_max);
    tb_top.temperature = 8'(temperature);
    tb_top.u_phy.set_refresh_rate(rate);
    clocks(8);
    reg_read(rsd_regs_status(), status);
    for (int pc = 0; pc < NUM_PC; pc++)
      if (rate_of(status, pc) != ((rate == 4) ? 2 : (rate == 2) ? 1 : 0))
        fail("ctrl", $sformatf("%s: PC%0d rate field %0d after the step", what, pc, rate_of(status, pc)));
  endtask

  task automatic test_refresh_step();
    logic [31:0] ages;
    start();
    reg_write(rsd_regs_ctrl(), 32'h1 | (32'(rsd_regs_policy_open()) << rsd_regs_ctrl_policy_shift()));
    debt_watch = 1;
    clear_monitor();
    order_check(1);
    fork
      every_bank_hits();
      begin
        // Postponed refresh at 1x, then two late steps to 4x with a return to 1x between them
        clocks(6 * TREFI_CLOCKS);
        late_step(96, 4, 40, "1x to 4x");
        clocks(12 * TREFI_CLOCKS / 4);
        tb_top.temperature = 8'd80;
        tb_top.u_phy.set_refresh_rate(1);
        clocks(5 * TREFI_CLOCKS);
        late_step(86, 2, 20, "1x to 2x");
        clocks(TREFI_CLOCKS / 2 - 200);
        late_step(97, 4, 10, "2x to 4x");
        clocks(8 * TREFI_CLOCKS / 4);
      end
    join_any
    disable fork;
    wait_idle();
    order_check(0);
    report_debt("refresh_step");
    $display("MEASURE refresh_step refpb %0d/%0d refab %0d/%0d orders_checked %0d", row_count[0][CMD_REFPB],
             row_count[1][CMD_REFPB], row_count[0][CMD_REFAB], row_count[1][CMD_REFAB], orders_checked());
    if (orders_checked() < 100) fail("ctrl", $sformatf("only %0d REFpb orders checked", orders_checked()));
    expect_errors_clear(rsd_regs_error_debt_limit(), "after the rate steps");
    reg_read(rsd_regs_error(), ages);
    $display("MEASURE refresh_step age_cap_error %0d", (ages & rsd_regs_error_age_cap()) != 0);
    debt_watch = 0;
    require_checked(100000);
  endtask

  // REFRESH FORCED ON A ROW-HIT STREAM
  task automatic test_refresh_forced_hit();
    int ticks = 24;
    int hot_bank, hot_debt_max = -100;
    longint unsigned stream_start, completed;
    int slow_windows = 0;
    logic [31:0] row_chunks[8];
    start(96);
    debt_watch = 1;
    clear_monitor();
    hot_bank = bank_index(0, 2, 1);
    for (int c = 0; c < 8; c++) row_chunks[c] = chunk_address(0, 0, 2, 1, 321, c);
    for (int c = 0; c < 8; c++) write_chunk(20 + c, row_chunks[c]);
    wait_idle();
    stream_start = cycle;
    fork
      begin : stream
        int k = 0;
        forever begin
          while (tb_top.u_axi.ar_queue.size() > 24) @(posedge tb_top.clk);
          read_chunk(k % 8, row_chunks[k % 8]);
          if (k % 64 == 63) write_chunk(20 + k % 8, row_chunks[(k / 64) % 8]);
          k++;
        end
      end
      begin
        for (int t = 0; t < ticks; t++) begin
          completed = tb_top.u_axi.r_last_count;
          for (int i = 0; i < TREFI_CLOCKS / 4 / 8; i++) begin
            int debt;
            clocks(8);
            debt = tb_top.u_phy.refresh_debt(0, hot_bank);
            if (debt > hot_debt_max) hot_debt_max = debt;
          end
          if (tb_top.u_axi.r_last_count == completed) slow_windows++;
        end
      end
    join_any
    disable fork;
    wait_idle();
    $display("MEASURE refresh_forced_hit refreshes_of_hot_bank %0d hot_debt_max %0d reads %0d", bank_refreshes[0][hot_bank],
             hot_debt_max, tb_top.u_axi.r_last_count);
    if (bank_refreshes[0][hot_bank] < ticks - 2 * DEBT_LIMIT)
      fail("ctrl", $sformatf("bank %0d refreshed %0d times in %0d ticks of its row-hit stream", hot_bank,
                             bank_refreshes[0][hot_bank], ticks));
    if (hot_debt_max > DEBT_LIMIT) fail("ctrl", $sformatf("hot bank debt reached %0d", hot_debt_max));
    if (slow_windows != 0) fail("ctrl", $sformatf("the row-hit stream made no progress in %0d tick windows", slow_windows));
    report_debt("refresh_forced_hit");
    report_stall("refresh_forced_hit");
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_age_cap(), "after the forced refresh");
    debt_watch = 0;
    require_checked(100000);
  endtask

  // SELF-REFRESH
  task automatic wait_self_refresh(input bit entered, input int timeout, input string what);
    logic [31:0] status;
    longint unsigned deadline = cycle + timeout;
    logic [31:0] both = rsd_regs_status_pc_in_sr(0) | rsd_regs_status_pc_in_sr(1);
    bit done;
    do begin
      reg_read(rsd_regs_status(), status);
      done = entered ? ((status & both) == both) : ((status & both) == 0);
    end while (!done && cycle < deadline);
    if (!done)
      fail("ctrl", $sformatf("%s: STATUS %08x after %0d clocks", what, status, timeout));
  endtask

  // At SRE every positive debt is paid and the device is in self-refresh.
  task automatic check_entry(input longint unsigned from_clock, input string what);
    // STATUS may show the state a few clocks ahead of the command.
    for (int i = 0; i < 100 && (first_command(0, CMD_SRE, from_clock) == NEVER ||
                                first_command(1, CMD_SRE, from_clock) == NEVER); i++)
      @(posedge tb_top.clk);
    clocks(2);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      longint unsigned sre_clock = NEVER;
      foreach (row_log[i]) if (row_log[i].pc == pc && row_log[i].clock >= from_clock && row_log[i].cmd == CMD_SRE) begin
        sre_clock = row_log[i].clock;
        break;
      end
      if (sre_clock == NEVER) begin
        fail("ctrl", $sformatf("%s: PC%0d issued no SRE", what, pc));
        continue;
      end
      if (!device_in_self_refresh(pc)) fail("ctrl", $sformatf("%s: PC%0d device not in self-refresh", what, pc));
    end
  endtask

  task automatic check_exit(input longint unsigned from_clock, input string what);
    longint unsigned status_clock = cycle;
    for (int i = 0; i < 300 && (first_command(0, CMD_SRX, from_clock) == NEVER ||
                                first_command(1, CMD_SRX, from_clock) == NEVER); i++)
      @(posedge tb_top.clk);
    clocks(2);
    for (int pc = 0; pc < NUM_PC; pc++)
      if (first_command(pc, CMD_SRX, from_clock) != NEVER && first_command(pc, CMD_SRX, from_clock) > status_clock)
        note("ctrl", $sformatf("%s: PC%0d SRX %0d clocks after STATUS showed the exit", what, pc,
                               first_command(pc, CMD_SRX, from_clock) - status_clock));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int srx = 0;
      foreach (row_log[i]) if (row_log[i].pc == pc && row_log[i].clock >= from_clock && row_log[i].cmd == CMD_SRX) srx++;
      if (srx == 0) fail("ctrl", $sformatf("%s: PC%0d issued no SRX", what, pc));
      if (device_in_self_refresh(pc)) fail("ctrl", $sformatf("%s: PC%0d device still in self-refresh", what, pc));
    end
  endtask

  function automatic longint unsigned first_command(input int pc, input int cmd, input longint unsigned from_clock);
    foreach (row_log[i]) if (row_log[i].pc == pc && row_log[i].cmd == cmd && row_log[i].clock >= from_clock) return row_log[i].clock;
    return NEVER;
  endfunction

  // The device models check the debt at each SRE, and the port monitor checks that no SRE follows a request by
  // fewer than D clocks.
  function automatic void sr_checks(input bit enable);
    sr_watch = enable;
    tb_top.u_phy.g_pc[0].u_dev.device.entry_check = enable;
    tb_top.u_phy.g_pc[1].u_dev.device.entry_check = enable;
  endfunction

  task automatic test_self_refresh();
    logic [31:0] base = chunk_address(0, 0, 0, 0, 500, 0);
    longint unsigned mark, idle_from, sre_clock;
    log_rows = 1;
    start();
    sr_checks(1);
    debt_watch = 1;
    clear_monitor();

    // Settled data in many banks
    random_traffic(400, 7, 30);
    wait_idle();
    random_traffic(100, 7, 0);
    wait_idle();

    // SOFTWARE REQUEST, TRAFFIC DURING ENTRY
    mark = cycle;
    reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req());
    reg_expect(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req(), "CTRL with SR_REQ");
    wait_self_refresh(1, 20000, "SR_REQ");
    check_entry(mark, "SR_REQ");
    clocks(2000);
    mark = cycle;
    reg_write(rsd_regs_ctrl(), 32'h9);
    wait_self_refresh(0, 5000, "SR_REQ cleared");
    check_exit(mark, "SR_REQ cleared");
    random_traffic(200, 7, 60);
    wait_idle();

    // Traffic that arrives while the entry is under way
    mark = cycle;
    reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req());
    random_traffic(20, 7, 50);
    reg_write(rsd_regs_ctrl(), 32'h9);
    wait_idle();
    clocks(1000);
    for (int pc = 0; pc < NUM_PC; pc++)
      if (device_in_self_refresh(pc)) fail("ctrl", $sformatf("PC%0d left in self-refresh after SR_REQ cleared", pc));

    // IDLE TIMEOUT, TRAFFIC DURING TXS
    // PC1 has been idle for longer than SR_IDLE already, so only PC0 is timed.
    mark = cycle;
    reg_write(rsd_regs_sr_idle(), 600);
    read_chunk(1, base);
    wait_idle();
    idle_from = cycle;
    wait_self_refresh(1, 20000, "idle timeout");
    check_entry(mark, "idle timeout");
    sre_clock = first_command(0, CMD_SRE, idle_from);
    if (sre_clock != NEVER && sre_clock + 100 < idle_from + 600)
      fail("ctrl", $sformatf("SRE %0d clocks after the last request, SR_IDLE is 600", sre_clock - idle_from));
    clocks(3000);
    mark = cycle;
    read_chunk(1, base);
    write_chunk(2, base + 32'h400);
    while (first_command(0, CMD_SRX, mark) == NEVER && first_command(1, CMD_SRX, mark) == NEVER && cycle < mark + 4000)
      @(posedge tb_top.clk);
    clocks(20);
    random_traffic(60, 7, 50);  // inside tXS
    wait_idle();
    check_exit(mark, "request in self-refresh");
    reg_write(rsd_regs_sr_idle(), 0);
    random_traffic(300, 7, 50);
    wait_idle();
    report_debt("self_refresh");
    expect_errors_clear(rsd_regs_error_debt_limit() | rsd_regs_error_age_cap(), "after self-refresh");
    debt_watch = 0;
    log_rows = 0;
    require_checked(50000);
  endtask

  // SELF-REFRESH RULES
  function automatic longint unsigned sre_after(input int pc, input longint unsigned from_clock);
    foreach (sre_clocks[pc][i]) if (sre_clocks[pc][i] >= from_clock) return sre_clocks[pc][i];
    return NEVER;
  endfunction

  function automatic longint unsigned srx_after(input int pc, input longint unsigned from_clock);
    foreach (srx_clocks[pc][i]) if (srx_clocks[pc][i] >= from_clock) return srx_clocks[pc][i];
    return NEVER;
  endfunction

  function automatic longint unsigned first_request_after(input longint unsigned from_clock);
    foreach (request_clocks[i]) if (request_clocks[i] >= from_clock) return request_clocks[i];
    return NEVER;
  endfunction

  task automatic wait_sre(input int pc, input longint unsigned from_clock, input int timeout);
    longint unsigned deadline = cycle + timeout;
    while (sre_after(pc, from_clock) == NEVER && cycle < deadline) @(posedge tb_top.clk);
  endtask

  task automatic pc_chunks(input int pc, input int count, input int row);
    for (int i = 0; i < count; i++) begin
      logic [31:0] address = chunk_address(0, pc, i % 4, (i / 4) % 4, row, i % 8);
      write_chunk(48 + i % 8, address);
      read_chunk(56 + i % 8, address);
    end
  endtask

  task automatic test_sr_rules();
    logic [31:0] open_ctrl = 32'h1 | (32'(rsd_regs_policy_open()) << rsd_regs_ctrl_policy_shift());
    longint unsigned mark, busy, sre, srx;
    int in_entry = 0, cancelled = 0, in_txs = 0;
    log_rows = 1;
    start();
    sr_checks(1);
    debt_watch = 1;
    clear_monitor();
    random_traffic(300, 16, 40);
    wait_idle();

    // SOFTWARE REQUEST
    // Both PCs enter. Requests of PC1 wake PC1 alone, and PC1 enters again once idle because SR_REQ stays set.
    mark = cycle;
    reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req());
    wait_self_refresh(1, 20000, "SR_REQ");
    check_entry(mark, "SR_REQ");
    clocks(400);
    mark = cycle;
    pc_chunks(1, 8, 801);
    wait_idle();
    if (srx_after(1, mark) == NEVER) fail("ctrl", "PC1 issued no SRX for requests of its own");
    if (srx_after(0, mark) != NEVER) fail("ctrl", "PC0 left self-refresh for requests of PC1");
    wait_sre(1, srx_after(1, mark), 5000);
    if (sre_after(1, srx_after(1, mark)) == NEVER) fail("ctrl", "PC1 did not enter again with SR_REQ set");
    mark = cycle;
    pc_chunks(0, 4, 802);
    wait_idle();
    if (srx_after(0, mark) == NEVER) fail("ctrl", "PC0 issued no SRX for requests of its own");

    // REQUESTS DURING TXS
    // After each SRX a request arrives a swept number of clocks later, most of them inside tXS.
    for (int round = 0; round < 6; round++) begin
      wait_sre(0, mark, 5000);
      clocks(100);
      mark = cycle;
      pc_chunks(0, 1, 803 + round);
      while (srx_after(0, mark) == NEVER && cycle < mark + 2000) @(posedge tb_top.clk);
      srx = srx_after(0, mark);
      if (srx == NEVER) begin
        fail("ctrl", $sformatf("tXS round %0d: no SRX", round));
        break;
      end
      clocks(5 + 30 * round);
      if (cycle < srx + timing_clocks(16)) in_txs++;
      pc_chunks(0, 2, 810 + round);
      wait_idle();
      mark = cycle;
    end
    reg_write(rsd_regs_ctrl(), 32'h9);
    wait_self_refresh(0, 5000, "SR_REQ cleared");
    random_traffic(100, 16, 50);
    wait_idle();

    // IDLE TIMEOUT
    // The idle count restarts while any request is outstanding or a column of the PC is pending.
    reg_write(rsd_regs_sr_idle(), 400);
    random_traffic(100, 16, 50);
    wait_idle();
    mark = cycle;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      wait_sre(pc, mark, 8000);
      sre = sre_after(pc, mark);
      busy = (last_busy_clock > last_column_clock[pc]) ? last_busy_clock : last_column_clock[pc];
      if (sre == NEVER) fail("ctrl", $sformatf("PC%0d no SRE within 8000 clocks with SR_IDLE 400", pc));
      else if (sre < busy + 400)
        fail("ctrl", $sformatf("PC%0d SRE %0d clocks after its last busy clock, SR_IDLE 400", pc, sre - busy));
      else $display("MEASURE sr_rules PC%0d idle SRE %0d clocks after the last busy clock", pc, sre - busy);
    end
    pc_chunks(0, 4, 820);
    pc_chunks(1, 4, 820);
    wait_idle();
    reg_write(rsd_regs_sr_idle(), 0);
    clocks(50);

    // REQUESTS DURING ENTRY
    // Open-page traffic on every bank postpones refresh, so an entry that starts when the port goes idle has
    // debt to pay. A request arrives a swept number of clocks into it and must cancel it.
    reg_write(rsd_regs_ctrl(), open_ctrl);
    for (int round = 0; round < 10; round++) begin
      longint unsigned arrival;
      int offset = 4 + round * 40;
      fork
        every_bank_hits();
        clocks(800);
      join_any
      disable fork;
      reg_write(rsd_regs_ctrl(), open_ctrl | rsd_regs_ctrl_sr_req());
      wait_idle();
      busy = last_busy_clock;
      if (cycle < busy + offset) clocks(int'(busy + offset - cycle));
      mark = cycle;
      read_chunk(1, bank_row_chunk(round % 2, round % NUM_BANKS, 1));
      while (first_request_after(mark) == NEVER && cycle < mark + 100) @(posedge tb_top.clk);
      arrival = first_request_after(mark);
      wait_idle();
      sre = sre_after(round % 2, busy);
      if (sre == NEVER || sre > arrival) begin
        in_entry++;
        if (sre == NEVER || sre > last_busy_clock) cancelled++;
      end
      note("ctrl", $sformatf("entry round %0d: request %0d clocks after idle, SRE %0d", round, arrival - busy,
                             (sre == NEVER) ? -1 : longint'(sre - busy)));
      reg_write(rsd_regs_ctrl(), open_ctrl);
      clocks(20);
      if (sre != NEVER) wait_self_refresh(0, 5000, "SR_REQ cleared after an entry round");
    end
    $display("MEASURE sr_rules in_entry %0d cancelled %0d in_txs %0d late_sre %0d", in_entry, cancelled, in_txs,
             sre_late);
    if (in_entry == 0) fail("ctrl", "no request arrived during a self-refresh entry");
    if (in_txs == 0) fail("ctrl", "no request arrived inside tXS");
    report_debt("sr_rules");
    expect_errors_clear(rsd_regs_error_debt_limit(), "after the self-refresh rules");
    sr_checks(0);
    debt_watch = 0;
    log_rows = 0;
    require_checked(20000);
  endtask

  // RESET IN EACH STATE
  // A reset during the initialization table, during a PHY update and a controller update, during a self-refresh
  // entry and inside tXS after an SRX. Requests wait on the port across each reset, APB reads go out in the first
  // clock after it, and the table runs again with its exact spacing.
  // The debt check is off from the reset to READY, because the two REFab of the default table can take a bank
  // that the device still counts as pulled in below -8.
  task automatic reset_then_init(input string what);
    logic [31:0] words[$];
    reset_async(4);
    tb_top.u_phy.set_refresh_check(0);
    for (int i = 0; i < 3; i++) begin
      read_chunk(i, random_chunk(17));
      write_chunk(8 + i, random_chunk(17));
    end
    release_reset();
    reg_expect(rsd_regs_config(), config_value(), {"CONFIG in the first clock after a reset ", what});
    reg_expect(rsd_regs_status(), 32'h0, {"STATUS after a reset ", what});
    reg_expect(rsd_regs_ctrl(), 32'h8, {"CTRL after a reset ", what});
    if (tb_top.phy_update_ack !== 1'b0 || tb_top.ctrl_update_req !== 1'b0)
      fail("ctrl", {"update handshake still set after a reset ", what});
    clocks(100);
    if (axi_ready_clock != NEVER) fail("ctrl", {"AXI ready before INIT_START after a reset ", what});
    for (int n = 0; n < 12; n++) begin
      logic [31:0] word;
      reg_read(rsd_regs_table(n), word);
      words.push_back(word);
    end
    row_log.delete();
    init_and_wait();
    tb_top.u_phy.set_refresh_check(1);
    check_table(words, {"table after a reset ", what}, 0);
    wait_idle();
    random_traffic(200, 17, 50);
    wait_idle();
  endtask

  task automatic test_reset_states();
    logic [31:0] data;
    log_rows = 1;
    start();
    random_traffic(200, 17, 50);
    wait_idle();

    // DURING THE TABLE
    reset_async(4);
    release_reset();
    clocks(4);
    reg_write(rsd_regs_ctrl(), 32'h9);
    clocks(200);
    reg_read(rsd_regs_status(), data);
    if (!(data & rsd_regs_status_init_busy())) fail("ctrl", $sformatf("STATUS %08x 200 clocks into the table", data));
    reset_then_init("during the table");

    // DURING A PHY UPDATE
    fork
      forever random_traffic(50, 17, 50);
      begin
        clocks(300);
        tb_top.u_phy.phy_update_req <= 1'b1;
        while (!tb_top.phy_update_ack) @(posedge tb_top.clk);
        clocks(20);
      end
    join_any
    disable fork;
    tb_top.u_phy.phy_update_req <= 1'b0;
    reset_then_init("during a PHY update");

    // DURING A CONTROLLER UPDATE
    tb_top.u_phy.ctrl_update_delay = 300;
    reg_write(rsd_regs_update_interval(), 200);
    fork
      forever random_traffic(50, 17, 50);
      begin
        while (!tb_top.ctrl_update_req) @(posedge tb_top.clk);
        clocks(30);
      end
    join_any
    disable fork;
    reset_then_init("during a controller update");
    tb_top.u_phy.ctrl_update_delay = 8;
    clocks(1000);
    if (tb_top.ctrl_update_req) fail("ctrl", "controller update after a reset cleared UPDATE_INTERVAL");

    // DURING A SELF-REFRESH ENTRY
    reg_write(rsd_regs_ctrl(), 32'h1 | (32'(rsd_regs_policy_open()) << rsd_regs_ctrl_policy_shift()));
    fork
      every_bank_hits();
      clocks(1500);
    join_any
    disable fork;
    reg_write(rsd_regs_ctrl(), 32'h1 | rsd_regs_ctrl_sr_req() | (32'(rsd_regs_policy_open()) << rsd_regs_ctrl_policy_shift()));
    // The reset lands with the first command of the entry on either PC, before any SRE.
    begin
      longint unsigned mark = cycle;
      bit started = 0;
      while (!(outstanding == 0 && tb_top.u_axi.pending() == 0) && cycle < mark + 5000) @(posedge tb_top.clk);
      mark = cycle;
      while (!started && cycle < mark + 2000) begin
        @(posedge tb_top.clk);
        #1;
        started = |tb_top.phy_row_valid;
      end
      if (sre_after(0, mark) != NEVER || sre_after(1, mark) != NEVER ||
          (tb_top.phy_row_valid[0] && int'(tb_top.phy_row_cmd[2:0]) == CMD_SRE) ||
          (tb_top.phy_row_valid[1] && int'(tb_top.phy_row_cmd[5:3]) == CMD_SRE))
        fail("ctrl", "SRE already out, so the reset did not land in the entry");
    end
    reset_then_init("during a self-refresh entry");

    // INSIDE TXS AFTER AN SRX
    begin
      longint unsigned mark = cycle;
      reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req());
      wait_self_refresh(1, 20000, "SR_REQ before the tXS reset");
      mark = cycle;
      reg_write(rsd_regs_ctrl(), 32'h9);
      while (srx_after(0, mark) == NEVER && cycle < mark + 2000) @(posedge tb_top.clk);
      clocks(20);
    end
    reset_then_init("inside tXS");
    expect_errors_clear(rsd_regs_error_debt_limit(), "after the resets");
    log_rows = 0;
    require_checked(5000);
  endtask

  // RESET DURING SELF-REFRESH
  task automatic test_reset_sr();
    logic [31:0] old[$];
    logic [31:0] data;
    logic [1023:0] beat;
    longint unsigned reads_before;
    bit nonzero = 0;
    start();
    for (int i = 0; i < 16; i++) begin
      old.push_back(random_chunk(8));
      write_chunk(i, old[i]);
    end
    wait_idle();
    reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_sr_req());
    wait_self_refresh(1, 20000, "SR_REQ before reset");
    clocks(500);

    // The PHY resets the DRAM along with the controller, so the device starts from power-up and the image is gone.
    reset_async(10);
    device_power_up();
    release_reset();
    reg_expect(rsd_regs_ctrl(), 32'h8, "CTRL after reset");
    reg_expect(rsd_regs_status(), 32'h0, "STATUS after reset");
    init_and_wait();

    // Old addresses read from the DRAM after its reset. The reference model still holds the old image, so these
    // reads are checked here against the device model's fresh contents.
    tb_top.u_scoreboard.enabled = 0;
    reads_before = tb_top.u_axi.r_last_count;
    fork
      begin
        int seen = 0;
        while (seen < 16) begin
          @(posedge tb_top.clk);
          if (tb_top.s_axi_rvalid && tb_top.s_axi_rready) begin
            if (tb_top.s_axi_rresp != 0) fail("ctrl", "read after the DRAM reset not OKAY");
            if (tb_top.s_axi_rdata != '0) nonzero = 1;
            seen++;
          end
        end
      end
      for (int i = 0; i < 16; i++) read_chunk(i, old[i]);
    join
    while (tb_top.u_axi.r_last_count < reads_before + 16) @(posedge tb_top.clk);
    tb_top.u_scoreboard.enabled = 1;
    if (nonzero) fail("ctrl", "read after the DRAM reset returned the old image");

    // Fresh writes over the old addresses, checked by the model.
    foreach (old[i]) write_chunk(i, old[i]);
    wait_idle();
    foreach (old[i]) read_chunk(16 + i, old[i]);
    random_traffic(500, 9, 50);
    wait_idle();
    require_checked(16 * 128);
  endtask

  // RESET WITH FULL QUEUES
  task automatic test_reset_full();
    logic [31:0] data;
    longint unsigned mark;
    start();
    tb_top.u_axi.hold_r = 1;
    tb_top.u_axi.hold_b = 1;
    for (int i = 0; i <= 128; i++) read_chunk(i % 16, random_chunk(10));
    for (int i = 0; i <= 64; i++) write_chunk(16 + i % 16, random_chunk(11));
    mark = cycle;
    while ((tb_top.u_axi.ar_count < 128 || tb_top.u_axi.aw_count < 64) && cycle < mark + 20000) @(posedge tb_top.clk);
    if (tb_top.u_axi.ar_count != 128 || tb_top.u_axi.aw_count != 64)
      fail("ctrl", $sformatf("%0d reads and %0d writes accepted before the reset, expected 128 and 64",
                             tb_top.u_axi.ar_count, tb_top.u_axi.aw_count));

    // Reset right behind a WR, so write recovery is in flight.
    mark = cycle;
    while (last_write_clock < mark && cycle < mark + 300) @(posedge tb_top.clk);
    if (last_write_clock < mark) note("ctrl", "no WR in flight at the reset");
    clocks(1);
    reset_async(6);
    tb_top.u_axi.hold_r = 0;
    tb_top.u_axi.hold_b = 0;
    read_chunk(5, random_chunk(12));
    write_chunk(6, random_chunk(12));
    release_reset();

    // First clock after reset: APB answers and AXI holds off until READY.
    reg_expect(rsd_regs_config(), config_value(), "CONFIG in the first clock after reset");
    reg_expect(rsd_regs_status(), 32'h0, "STATUS after reset");
    clocks(200);
    if (axi_ready_clock != NEVER) fail("ctrl", $sformatf("AXI ready at clock %0d before INIT_START", axi_ready_clock));
    init_and_wait();
    if (axi_ready_clock + 1 < not_ready_clock) fail("ctrl", "AXI ready before READY");
    wait_idle();
    random_traffic(800, 12, 50);
    wait_idle();
    require_checked(400 * 128);
  endtask

  // COUNTERS
  task automatic read_counters(output logic [31:0] values[NUM_PC][12]);
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 0; n < rsd_regs_num_counters(); n++) reg_read(rsd_regs_counter(pc, rsd_regs_counter_index(n)), values[pc][n]);
  endtask

  // Device model counts of PRE, REFPB and REFAB, which go on while the channel is idle
  function automatic longint unsigned idle_count(input int pc, input int n);
    case (n)
      3: return tb_top.u_phy.precharges(pc) + tb_top.u_phy.precharge_alls(pc);
      4: return tb_top.u_phy.refreshes_per_bank(pc);
      5: return tb_top.u_phy.refreshes_all_bank(pc);
      default: return 0;
    endcase
  endfunction

  // Compare with the device model and the port monitor. Refresh goes on while the counters are read, so PRE,
  // REFPB and REFAB are compared with the model as it was right after their own read. A command can still land
  // between the two, so they may trail the model by one.
  task automatic compare_counters(input string what);
    logic [31:0] values[NUM_PC][12];
    longint unsigned expected;
    longint unsigned at_read[NUM_PC][12];
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 0; n < rsd_regs_num_counters(); n++) begin
        reg_read(rsd_regs_counter(pc, rsd_regs_counter_index(n)), values[pc][n]);
        at_read[pc][n] = idle_count(pc, n);
      end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      longint unsigned pre_now = at_read[pc][3];
      longint unsigned refpb_now = at_read[pc][4];
      longint unsigned refab_now = at_read[pc][5];
      if (values[pc][0] != tb_top.u_phy.reads(pc))
        fail("ctrl", $sformatf("%s PC%0d READS %0d, device %0d", what, pc, values[pc][0], tb_top.u_phy.reads(pc)));
      if (values[pc][1] != tb_top.u_phy.writes(pc))
        fail("ctrl", $sformatf("%s PC%0d WRITES %0d, device %0d", what, pc, values[pc][1], tb_top.u_phy.writes(pc)));
      if (values[pc][2] != tb_top.u_phy.activates(pc))
        fail("ctrl", $sformatf("%s PC%0d ACT %0d, device %0d", what, pc, values[pc][2], tb_top.u_phy.activates(pc)));
      if (values[pc][3] != pre_now && values[pc][3] + 1 != pre_now)
        fail("ctrl", $sformatf("%s PC%0d PRE %0d, device PRE+PREA %0d", what, pc, values[pc][3], pre_now));
      if (values[pc][4] != refpb_now && values[pc][4] + 1 != refpb_now)
        fail("ctrl", $sformatf("%s PC%0d REFPB %0d, device %0d", what, pc, values[pc][4], refpb_now));
      if (values[pc][5] != refab_now && values[pc][5] + 1 != refab_now)
        fail("ctrl", $sformatf("%s PC%0d REFAB %0d, device %0d", what, pc, values[pc][5], refab_now));
      if (values[pc][6] != row_hits[pc])
        fail("ctrl", $sformatf("%s PC%0d ROW_HITS %0d, port %0d", what, pc, values[pc][6], row_hits[pc]));
      if (values[pc][10] < direction_changes[pc])
        fail("ctrl", $sformatf("%s PC%0d TURNAROUNDS %0d, port shows %0d direction changes", what, pc, values[pc][10],
                               direction_changes[pc]));
      expected = tb_top.u_phy.reads(pc) + tb_top.u_phy.writes(pc);
      if (values[pc][11] != expected)
        fail("ctrl", $sformatf("%s PC%0d BUSY_SLOTS %0d, device RD+WR %0d", what, pc, values[pc][11], expected));
      $display("MEASURE counters %s PC%0d reads %0d writes %0d act %0d pre %0d refpb %0d refab %0d hits %0d fwd %0d merge %0d rmw %0d turn %0d busy %0d",
               what, pc, values[pc][0], values[pc][1], values[pc][2], values[pc][3], values[pc][4], values[pc][5],
               values[pc][6], values[pc][7], values[pc][8], values[pc][9], values[pc][10], values[pc][11]);
    end
  endtask

  // Zero every counter in the device model, the port monitor and the block at one edge.
  task automatic clear_all_counters();
    @(posedge tb_top.clk);
    fork
      reg_write(rsd_regs_ctrl(), 32'h9 | rsd_regs_ctrl_counter_clear());
      begin
        // The clear lands with the APB access phase, two edges after the setup.
        clocks(2);
        tb_top.u_phy.clear_counters();
        clear_monitor();
      end
    join
  endtask

  task automatic test_counters();
    logic [31:0] values[NUM_PC][12];
    logic [31:0] stream_row[8];
    logic [31:0] target, merge_target;
    start();
    random_traffic(300, 13, 50);
    wait_idle();
    clocks(200);

    // COUNTER_CLEAR
    clear_all_counters();
    read_counters(values);
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int n = 0; n < 12; n++)
        if (n != 4 && n != 5 && values[pc][n] != 0)
          fail("ctrl", $sformatf("PC%0d counter %0d is %0d after COUNTER_CLEAR", pc, n, values[pc][n]));

    // KNOWN PATTERN
    // Eight chunks of one row written then read twice, in each of four banks, then random traffic.
    for (int bank = 0; bank < 4; bank++)
      for (int c = 0; c < 8; c++) write_chunk(bank, chunk_address(0, bank % 2, bank, 3 - bank, 900, c));
    wait_idle();
    for (int pass = 0; pass < 2; pass++)
      for (int bank = 0; bank < 4; bank++)
        for (int c = 0; c < 8; c++) read_chunk(bank, chunk_address(0, bank % 2, bank, 3 - bank, 900, c));
    wait_idle();
    random_traffic(500, 13, 60);
    wait_idle();
    clocks(100);
    compare_counters("pattern");

    // READ-MERGE-WRITE, one partial column
    clear_all_counters();
    begin
      logic [1023:0] data[$];
      logic [127:0] strb[$];
      data.push_back({32{$urandom}});
      strb.push_back(128'h0000_ffff);
      tb_top.u_axi.write(8'd3, chunk_address(0, 0, 1, 1, 901, 2), 0, 7, INCR, data, strb);
    end
    wait_idle();
    clocks(100);
    read_counters(values);
    if (values[0][9] + values[1][9] != 1) fail("ctrl", $sformatf("RMWS %0d/%0d after one partial column", values[0][9], values[1][9]));
    compare_counters("rmw");

    // FORWARD AND MERGE
    // A read stream to one pseudo-channel holds it in read mode, so a lone write waits in its queue. A second write
    // to the same chunk merges, and a read of it is forwarded.
    for (int c = 0; c < 8; c++) stream_row[c] = chunk_address(0, 0, 3, 0, 902, c);
    target = chunk_address(0, 0, 0, 2, 903, 1);
    clear_all_counters();
    fork
      begin : stream
        int k = 0;
        forever begin
          while (tb_top.u_axi.ar_queue.size() > 8) @(posedge tb_top.clk);
          read_chunk(k % 4, stream_row[k % 8]);
          k++;
        end
      end
      begin
        logic [1023:0] data[$];
        logic [127:0] strb[$];
        longint unsigned b_before = tb_top.u_axi.b_count;
        clocks(200);
        data.push_back({32{$urandom}});
        strb.push_back({64'h0, {64{1'b1}}});
        tb_top.u_axi.write(8'd9, target, 0, 7, INCR, data, strb);
        data[0] = {32{$urandom}};
        strb[0] = {{64{1'b1}}, 64'h0};
        tb_top.u_axi.write(8'd9, target, 0, 7, INCR, data, strb);
        while (tb_top.u_axi.b_count < b_before + 2) @(posedge tb_top.clk);
        read_chunk(10, target);
        clocks(400);
      end
    join_any
    disable fork;
    wait_idle();
    clocks(100);
    read_counters(values);
    $display("MEASURE counters forwards %0d merges %0d", values[0][7], values[0][8]);
    if (values[0][8] != 1) fail("ctrl", $sformatf("PC0 MERGES %0d, expected 1", values[0][8]));
    if (values[0][7] != 4) fail("ctrl", $sformatf("PC0 FORWARDS %0d, expected 4", values[0][7]));
    compare_counters("forward");
    require_checked(10000);
  endtask

  // DISPATCH
  function automatic bit owns(input string name);
    case (name)
      "init_default", "init_table", "registers", "update_phy", "update_ctrl", "refresh_hot", "refresh_forced_hit",
      "self_refresh", "reset_sr", "reset_full", "counters", "init_skew", "refresh_step", "sr_rules",
      "reset_states", "age_random":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run(input string name);
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    case (name)
      "init_default": test_init_default();
      "init_table": test_init_table();
      "registers": test_registers();
      "update_phy": test_update_phy();
      "update_ctrl": test_update_ctrl();
      "refresh_hot": test_refresh_hot();
      "refresh_forced_hit": test_refresh_forced_hit();
      "self_refresh": test_self_refresh();
      "reset_sr": test_reset_sr();
      "reset_full": test_reset_full();
      "counters": test_counters();
      "init_skew": test_init_skew();
      "refresh_step": test_refresh_step();
      "age_random": test_age_random();
      "sr_rules": test_sr_rules();
      "reset_states": test_reset_states();
      default: fail("ctrl", {"unknown test ", name});
    endcase
  endtask

endmodule
