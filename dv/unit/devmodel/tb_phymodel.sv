`timescale 1ps / 1ps

module tb_phymodel;

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam integer ROW_W = 15;
  localparam integer PORTS = RSD_NUM_PC * RSD_NUM_SLOTS;

  logic clk = 0;
  logic rst_n = 0;

  logic [RSD_NUM_PC-1:0] phy_row_valid = '0;
  logic [RSD_NUM_PC*RSD_ROW_CMD_W-1:0] phy_row_cmd = '0;
  logic [RSD_NUM_PC*RSD_SID_W-1:0] phy_row_sid = '0;
  logic [RSD_NUM_PC*RSD_BG_W-1:0] phy_row_bg = '0;
  logic [RSD_NUM_PC*RSD_BA_W-1:0] phy_row_ba = '0;
  logic [RSD_NUM_PC*ROW_W-1:0] phy_row_row = '0;
  logic [RSD_NUM_PC*RSD_MR_NUM_W-1:0] phy_row_mr = '0;
  logic [RSD_NUM_PC*RSD_MR_VALUE_W-1:0] phy_row_value = '0;
  logic [PORTS-1:0] phy_col_valid = '0;
  logic [PORTS-1:0] phy_col_write = '0;
  logic [PORTS-1:0] phy_col_ap = '0;
  logic [PORTS*RSD_SID_W-1:0] phy_col_sid = '0;
  logic [PORTS*RSD_BG_W-1:0] phy_col_bg = '0;
  logic [PORTS*RSD_BA_W-1:0] phy_col_ba = '0;
  logic [PORTS*RSD_COL_W-1:0] phy_col_col = '0;
  logic [PORTS-1:0] phy_wdata_valid = '0;
  logic [PORTS*RSD_COL_DATA_W-1:0] phy_wdata = '0;
  wire [PORTS-1:0] phy_rdata_valid;
  wire [PORTS*RSD_COL_DATA_W-1:0] phy_rdata;
  wire phy_init_complete;
  wire phy_update_req;
  logic phy_update_ack = 0;
  logic ctrl_update_req = 0;
  wire ctrl_update_ack;

  always #(RSD_CLOCK_PS / 2) clk = ~clk;

  always @(posedge clk) rsd_tb_pkg::cycle++;

  rsd_phy_model #(
      .NUM_BANKS(48),
      .ROW_W(ROW_W)
  ) u_phy (
      .clk(clk),
      .rst_n(rst_n),
      .phy_row_valid(phy_row_valid),
      .phy_row_cmd(phy_row_cmd),
      .phy_row_sid(phy_row_sid),
      .phy_row_bg(phy_row_bg),
      .phy_row_ba(phy_row_ba),
      .phy_row_row(phy_row_row),
      .phy_row_mr(phy_row_mr),
      .phy_row_value(phy_row_value),
      .phy_col_valid(phy_col_valid),
      .phy_col_write(phy_col_write),
      .phy_col_ap(phy_col_ap),
      .phy_col_sid(phy_col_sid),
      .phy_col_bg(phy_col_bg),
      .phy_col_ba(phy_col_ba),
      .phy_col_col(phy_col_col),
      .phy_wdata_valid(phy_wdata_valid),
      .phy_wdata(phy_wdata),
      .phy_rdata_valid(phy_rdata_valid),
      .phy_rdata(phy_rdata),
      .phy_init_complete(phy_init_complete),
      .phy_update_req(phy_update_req),
      .phy_update_ack(phy_update_ack),
      .ctrl_update_req(ctrl_update_req),
      .ctrl_update_ack(ctrl_update_ack)
  );

  int passes = 0;
  int failures = 0;
  int saved_count;
  int saved_limit;
  int read_latency = 9;
  // CONTROLLER SIDE
  // Commands are staged and put on the port for exactly one clock by next_clock.
  logic [RSD_NUM_PC-1:0] stage_row_valid = '0;
  logic [RSD_NUM_PC*RSD_ROW_CMD_W-1:0] stage_row_cmd = '0;
  logic [RSD_NUM_PC*RSD_SID_W-1:0] stage_row_sid = '0;
  logic [RSD_NUM_PC*RSD_BG_W-1:0] stage_row_bg = '0;
  logic [RSD_NUM_PC*RSD_BA_W-1:0] stage_row_ba = '0;
  logic [RSD_NUM_PC*ROW_W-1:0] stage_row_row = '0;
  logic [PORTS-1:0] stage_col_valid = '0;
  logic [PORTS-1:0] stage_col_write = '0;
  logic [PORTS-1:0] stage_col_ap = '0;
  logic [PORTS*RSD_SID_W-1:0] stage_col_sid = '0;
  logic [PORTS*RSD_BG_W-1:0] stage_col_bg = '0;
  logic [PORTS*RSD_BA_W-1:0] stage_col_ba = '0;
  logic [PORTS*RSD_COL_W-1:0] stage_col_col = '0;
  logic [PORTS-1:0] stage_wdata_valid = '0;
  logic [PORTS*RSD_COL_DATA_W-1:0] stage_wdata = '0;

  function automatic void row(int pc, int cmd, int sid, int bg, int ba, int row_address = 0);
    stage_row_valid[pc] = 1;
    stage_row_cmd[pc*RSD_ROW_CMD_W+:RSD_ROW_CMD_W] = cmd;
    stage_row_sid[pc*RSD_SID_W+:RSD_SID_W] = sid;
    stage_row_bg[pc*RSD_BG_W+:RSD_BG_W] = bg;
    stage_row_ba[pc*RSD_BA_W+:RSD_BA_W] = ba;
    stage_row_row[pc*ROW_W+:ROW_W] = row_address;
  endfunction

  function automatic void col(int port, bit write, int sid, int bg, int ba, int column, bit ap = 0);
    stage_col_valid[port] = 1;
    stage_col_write[port] = write;
    stage_col_ap[port] = ap;
    stage_col_sid[port*RSD_SID_W+:RSD_SID_W] = sid;
    stage_col_bg[port*RSD_BG_W+:RSD_BG_W] = bg;
    stage_col_ba[port*RSD_BA_W+:RSD_BA_W] = ba;
    stage_col_col[port*RSD_COL_W+:RSD_COL_W] = column;
  endfunction

  function automatic void wdata(int port, logic [RSD_COL_DATA_W-1:0] data);
    stage_wdata_valid[port] = 1;
    stage_wdata[port*RSD_COL_DATA_W+:RSD_COL_DATA_W] = data;
  endfunction

  task automatic next_clock(int count = 1);
    repeat (count) begin
      @(posedge clk);
      phy_row_valid <= stage_row_valid;
      phy_row_cmd <= stage_row_cmd;
      phy_row_sid <= stage_row_sid;
      phy_row_bg <= stage_row_bg;
      phy_row_ba <= stage_row_ba;
      phy_row_row <= stage_row_row;
      phy_col_valid <= stage_col_valid;
      phy_col_write <= stage_col_write;
      phy_col_ap <= stage_col_ap;
      phy_col_sid <= stage_col_sid;
      phy_col_bg <= stage_col_bg;
      phy_col_ba <= stage_col_ba;
      phy_col_col <= stage_col_col;
      phy_wdata_valid <= stage_wdata_valid;
      phy_wdata <= stage_wdata;
      stage_row_valid   = '0;
      stage_col_valid   = '0;
      stage_wdata_valid = '0;
    end
  endtask

  function automatic logic [RSD_COL_DATA_W-1:0] pattern(int seed);
    return {8{seed[15:0], 16'ha5c3 ^ seed[15:0]}};
  endfunction

  // CASE FRAME
  function automatic void report(string name, bit ok, string reason);
    if (ok) begin
      passes++;
      $display("PASS %s", name);
    end else begin
      failures++;
      $display("FAIL %s: %s", name, reason);
    end
  endfunction

  function automatic void expect_errors_begin();
    saved_count = rsd_tb_pkg::error_count;
    saved_limit = rsd_tb_pkg::error_limit;
    rsd_tb_pkg::error_limit = 0;
  endfunction

  function automatic void expect_errors_end(string name);
    int flagged = rsd_tb_pkg::error_count - saved_count;
    rsd_tb_pkg::error_count = saved_count;
    rsd_tb_pkg::error_limit = saved_limit;
    report(name, flagged > 0, "not flagged");
  endfunction

  function automatic void expect_clean(string name, int errors_before);
    report(name, rsd_tb_pkg::error_count == errors_before, $sformatf(
           "%0d errors", rsd_tb_pkg::error_count - errors_before));
  endfunction

  // One REFpb to each of the 48 banks of PC1, four clocks apart, and then a second round, each bank at the
  // forced level
  task automatic refresh_every_bank_twice();
    for (int round = 0; round < 2; round++) begin
      u_phy.g_pc[1].u_dev.device.restart_debt();
      for (int bank = 0; bank < 48; bank++) begin
        row(1, RSD_CMD_REFPB, bank / 16, (bank / 4) % 4, bank % 4);
        next_clock(4);
      end
    end
  endtask

  // Opens a fresh bank pair on PC0 far from anything earlier, and returns when tRCD has passed.
  int next_row = 100;
  task automatic open_pair(int bg_a, int bg_b);
    next_clock(40);
    row(0, RSD_CMD_PREA, 0, 0, 0);
    next_clock(8);
    row(0, RSD_CMD_ACT, 0, bg_a, 0, next_row);
    next_clock(2);
    row(0, RSD_CMD_ACT, 0, bg_b, 0, next_row);
    next_clock(7);
    next_row++;
  endtask

  // READ RETURN
  // Command and data clocks are both taken from sampled port values, so their difference is the
  // latency.
  longint edges = 0;
  longint rd_clock = 0;
  longint seen_clock = 0;
  logic [PORTS-1:0] seen_valid;
  logic [PORTS*RSD_COL_DATA_W-1:0] seen_data;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (|(phy_col_valid & ~phy_col_write)) rd_clock <= edges;
    if (|phy_rdata_valid) begin
      seen_valid <= phy_rdata_valid;
      seen_data  <= phy_rdata;
      seen_clock <= edges;
    end
  end

  initial begin
    int errors_before;
    void'($value$plusargs("RD_LAT=%d", read_latency));

    // RESET AND INIT
    repeat (3) @(posedge clk);
    rst_n <= 1;
    errors_before = rsd_tb_pkg::error_count;
    repeat (30) @(posedge clk);
    report("phy_init_complete rises after reset", phy_init_complete === 1, "still low");

    // Two REFab take the debt from the reset level to 4, which covers the length of this bench.
    row(0, RSD_CMD_REFAB, 0, 0, 0);
    row(1, RSD_CMD_REFAB, 0, 0, 0);
    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);
    row(0, RSD_CMD_REFAB, 0, 0, 0);
    row(1, RSD_CMD_REFAB, 0, 0, 0);
    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);
    report("REFab lowers the debt", u_phy.refresh_debt(1, 47) == 4, $sformatf(
           "debt %0d", u_phy.refresh_debt(1, 47)));

    // WRITE THEN READ, BOTH SLOTS
    open_pair(0, 1);
    col(0, 1, 0, 0, 0, 4);
    col(1, 1, 0, 1, 0, 9);
    next_clock(2);
    wdata(0, pattern(11));
    wdata(1, pattern(22));
    next_clock(8);
    col(0, 0, 0, 0, 0, 4);
    col(1, 0, 0, 1, 0, 9);
    next_clock(read_latency + 4);
    report("read data after exactly the read latency", seen_clock == rd_clock + read_latency,
           $sformatf("RD in clock %0d, data in clock %0d", rd_clock, seen_clock));
    report("both slots return their columns",
           seen_valid[1:0] == 2'b11 && seen_data[0+:RSD_COL_DATA_W] == pattern(11
           ) && seen_data[RSD_COL_DATA_W+:RSD_COL_DATA_W] == pattern(22), "wrong data or slots");
    report("device image holds the write", u_phy.peek(0, 0, 1, 0, next_row - 1, 9) == pattern(22),
           "peek differs");
    expect_clean("legal write and read traffic", errors_before);
    report("counters count the traffic", u_phy.writes(0) == 2 && u_phy.reads(0
           ) == 2 && u_phy.busy_slots(0) == 4 && u_phy.activates(0) == 2 && u_phy.precharge_alls(0
           ) == 1 && u_phy.refreshes_all_bank(1) == 2, "counts differ");
    report("utilization and ACT rate", u_phy.utilization(0
           ) == 4.0 / (2.0 * real'(u_phy.clocks())) && u_phy.activate_rate(0
           ) == 2.0 / real'(u_phy.clocks()), "ratios differ");

    // WRITE DATA PLACEMENT
    open_pair(2, 3);
    expect_errors_begin();
    col(0, 1, 0, 2, 0, 1);
    next_clock();
    wdata(0, pattern(1));
    next_clock(4);
    expect_errors_end("write data one clock early");

    open_pair(0, 2);
    expect_errors_begin();
    col(0, 1, 0, 0, 0, 1);
    next_clock(3);
    wdata(0, pattern(2));
    next_clock(4);
    expect_errors_end("write data one clock late");

    open_pair(1, 3);
    expect_errors_begin();
    col(0, 1, 0, 1, 0, 1);
    next_clock(6);
    expect_errors_end("write data missing");

    next_clock(10);
    expect_errors_begin();
    wdata(3, pattern(3));
    next_clock(4);
    expect_errors_end("spurious write data");

    // SAME-CLOCK RULES
    open_pair(0, 1);
    expect_errors_begin();
    col(0, 0, 0, 0, 0, 1);
    col(1, 0, 0, 1, 0, 5);
    next_clock(read_latency + 4);
    expect_errors_end("two slots at one column position");

    open_pair(2, 3);
    expect_errors_begin();
    row(0, RSD_CMD_PRE, 0, 2, 0);
    col(0, 0, 0, 2, 0, 1);
    next_clock(read_latency + 4);
    expect_errors_end("column with a PRE of its bank");

    // TIMING THROUGH THE PORT
    open_pair(0, 1);
    expect_errors_begin();
    col(0, 0, 0, 0, 0, 0);
    col(1, 0, 0, 0, 0, 1);
    next_clock(read_latency + 4);
    expect_errors_end("two slots in one bank group");

    errors_before = rsd_tb_pkg::error_count;
    open_pair(0, 1);
    col(0, 0, 0, 0, 0, 0);
    col(1, 0, 0, 1, 0, 1);
    next_clock();
    col(0, 0, 0, 0, 0, 2);
    col(1, 0, 0, 1, 0, 3);
    next_clock(read_latency + 4);
    expect_clean("one bank group per slot on consecutive clocks", errors_before);

    // PHY UPDATE
    errors_before = rsd_tb_pkg::error_count;
    next_clock(40);
    fork
      u_phy.phy_update(20);
      begin
        while (!phy_update_req) @(posedge clk);
        repeat (5) @(posedge clk);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update acked in 5 clocks and released", errors_before);

    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        repeat (RSD_UPDATE_ACK_MAX + 3) @(posedge clk);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack past the bound");

    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        phy_update_ack <= 1;
        repeat (3) @(posedge clk);
        row(0, RSD_CMD_PREA, 0, 0, 0);
        next_clock();
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("command while the update is acked");

    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        repeat (3) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    next_clock(4);
    expect_errors_end("ack held after the request drops");

    // Each REFab beyond the first before the ack adds tRFCab to the bound.
    errors_before = rsd_tb_pkg::error_count;
    row(0, RSD_CMD_PREA, 0, 0, 0);
    row(1, RSD_CMD_PREA, 0, 0, 0);
    next_clock(10);
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(0, RSD_CMD_REFAB, 0, 0, 0);
        next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);
        row(0, RSD_CMD_REFAB, 0, 0, 0);
        next_clock(10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack after two REFab within the longer bound", errors_before);

    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);
    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(1, RSD_CMD_REFAB, 0, 0, 0);
        next_clock(RSD_UPDATE_ACK_MAX + RSD_TRFCAB_PS / RSD_CLOCK_PS + 10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack after one REFab past 96 clocks plus tRFCab");
    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);

    // A REFab issued before the request adds the rest of its tRFCab (W) to the bound.
    errors_before = rsd_tb_pkg::error_count;
    row(1, RSD_CMD_REFAB, 0, 0, 0);
    next_clock(20);
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        next_clock(RSD_UPDATE_ACK_MAX + RSD_TRFCAB_PS / RSD_CLOCK_PS - 30);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack within 96 clocks plus the tRFCab left of a REFab before it", errors_before);

    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);
    row(1, RSD_CMD_REFAB, 0, 0, 0);
    next_clock(20);
    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        next_clock(RSD_UPDATE_ACK_MAX + RSD_TRFCAB_PS / RSD_CLOCK_PS - 10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack past 96 clocks plus the tRFCab left of a REFab before it");
    next_clock(RSD_TRFCAB_PS / RSD_CLOCK_PS + 1);

    // A REFpb below the forced level adds nothing.
    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(1, RSD_CMD_REFPB, 0, 0, 1);
        next_clock(4);
        row(1, RSD_CMD_REFPB, 0, 0, 2);
        next_clock(RSD_UPDATE_ACK_MAX + 2);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack after two unforced REFpb past 96 clocks");
    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);

    // With tRFCab programmed longer than in the default set the bound does not apply.
    u_phy.g_pc[0].u_dev.device.set_timing(rsd_dev_pkg::T_RFCAB, 400);
    u_phy.g_pc[1].u_dev.device.set_timing(rsd_dev_pkg::T_RFCAB, 400);
    errors_before = rsd_tb_pkg::error_count;
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        next_clock(RSD_UPDATE_ACK_MAX + 50);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack not held to the bound with a longer tRFCab", errors_before);
    u_phy.g_pc[0].u_dev.device.set_timing(rsd_dev_pkg::T_RFCAB, RSD_TRFCAB_SL);
    u_phy.g_pc[1].u_dev.device.set_timing(rsd_dev_pkg::T_RFCAB, RSD_TRFCAB_SL);

    // REFpb terms of the ack bound, charged for banks at the forced level
    u_phy.g_pc[1].u_dev.device.restart_debt();
    errors_before = rsd_tb_pkg::error_count;
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(1, RSD_CMD_REFPB, 0, 0, 1);
        next_clock(4);
        row(1, RSD_CMD_REFPB, 0, 0, 2);
        next_clock(RSD_UPDATE_ACK_MAX + 2 * 10 - 10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack after two REFpb within 96 clocks plus 10 per REFpb", errors_before);

    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);
    u_phy.g_pc[1].u_dev.device.restart_debt();
    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(1, RSD_CMD_REFPB, 0, 0, 1);
        next_clock(4);
        row(1, RSD_CMD_REFPB, 0, 0, 2);
        next_clock(RSD_UPDATE_ACK_MAX + 2 * 10 + 6);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack after two REFpb past 96 clocks plus 10 per REFpb");

    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);
    u_phy.g_pc[1].u_dev.device.restart_debt();
    errors_before = rsd_tb_pkg::error_count;
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        row(1, RSD_CMD_REFPB, 0, 0, 3);
        next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);
        u_phy.g_pc[1].u_dev.device.restart_debt();
        row(1, RSD_CMD_REFPB, 0, 0, 3);
        next_clock(RSD_UPDATE_ACK_MAX + 2 * 10 - 10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack after two REFpb of one bank within the bound with tRFCpb", errors_before);
    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);

    // Two REFpb to every bank give a count bound of 1,120 clocks, above the 800 of the table for 48
    // banks, so an ack between the two fails on the fixed bound alone.
    errors_before = rsd_tb_pkg::error_count;
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        refresh_every_bank_twice();
        next_clock(800 - 2 * 48 * 4 - 20);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_clean("update ack after 96 REFpb within the fixed bound", errors_before);
    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);

    expect_errors_begin();
    fork
      u_phy.phy_update(10);
      begin
        while (!phy_update_req) @(posedge clk);
        refresh_every_bank_twice();
        next_clock(800 - 2 * 48 * 4 + 10);
        phy_update_ack <= 1;
        while (phy_update_req) @(posedge clk);
        phy_update_ack <= 0;
      end
    join
    expect_errors_end("update ack after 96 REFpb past the fixed bound");
    next_clock(RSD_TRFCPB_PS / RSD_CLOCK_PS + 1);

    u_phy.refresh_start();
    report("refresh start raises the debt to the forced level", u_phy.refresh_debt(0, 0) == 6,
           $sformatf("debt %0d", u_phy.refresh_debt(0, 0)));

    // CONTROLLER UPDATE
    errors_before = rsd_tb_pkg::error_count;
    @(posedge clk);
    ctrl_update_req <= 1;
    while (!ctrl_update_ack) @(posedge clk);
    ctrl_update_req <= 0;
    while (ctrl_update_ack) @(posedge clk);
    expect_clean("controller update answered and released", errors_before);

    expect_errors_begin();
    ctrl_update_req <= 1;
    next_clock(2);
    row(0, RSD_CMD_PREA, 0, 0, 0);
    next_clock();
    while (!ctrl_update_ack) @(posedge clk);
    ctrl_update_req <= 0;
    while (ctrl_update_ack) @(posedge clk);
    expect_errors_end("command during a controller update");

    // RESET IN FLIGHT
    errors_before = rsd_tb_pkg::error_count;
    open_pair(0, 1);
    col(0, 1, 0, 0, 0, 7);
    next_clock();
    rst_n <= 0;
    next_clock(3);
    rst_n <= 1;
    next_clock(30);
    expect_clean("write data lost to a reset is not flagged", errors_before);
    report("init complete drops in reset and rises again", phy_init_complete === 1, "still low");

    if (rsd_tb_pkg::error_count != 0) begin
      failures++;
      $display("FAIL phymodel: %0d unexpected model errors", rsd_tb_pkg::error_count);
    end
    $display("phymodel: %0d passed, %0d failed", passes, failures);
    if (failures != 0) $fatal(1, "phymodel unit test failed");
    $finish;
  end

endmodule
