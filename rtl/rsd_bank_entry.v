// Open row and timers of one bank.
module rsd_bank_entry #(
    parameter integer ROW_W   = 15,
    parameter integer TIMER_W = 9,
    parameter integer ACT_W   = 10
) (
    clk,
    rst_n,
    cmd_act,
    cmd_pre,
    cmd_prea,
    cmd_refpb,
    cmd_col,
    cmd_col_ap,
    cmd_row,
    act_act_slots,
    act_act_block,
    ras_slots,
    ras_block,
    rcd_slots,
    rcd_block,
    pre_act_slots,
    pre_act_block,
    rfcpb_slots,
    rfcpb_block,
    col_pre_slots,
    col_pre_block,
    col_act_slots,
    col_act_block,
    open_next,
    row_next,
    act_ready,
    pre_ready,
    col_ready,
    idle_aged,
    pre_ready_aged,
    refresh_aged,
    unknown
);

  localparam integer SLOTS = 2;

  input wire clk;
  input wire rst_n;

  // COMMANDS TO THIS BANK THIS CLOCK
  input wire cmd_act;
  input wire cmd_pre;
  input wire cmd_prea;
  input wire cmd_refpb;
  input wire [SLOTS-1:0] cmd_col;  // [slot]
  input wire [SLOTS-1:0] cmd_col_ap;  // every slot, whatever its bank
  input wire [ROW_W-1:0] cmd_row;

  // LOAD VALUES SHARED BY ALL BANKS
  input wire [ACT_W-1:0] act_act_slots;  // through tRC, and through tRAS and tRP
  input wire act_act_block;
  input wire [TIMER_W-1:0] ras_slots;
  input wire ras_block;
  input wire [TIMER_W-1:0] rcd_slots;
  input wire [SLOTS-1:0] rcd_block;
  input wire [ACT_W-1:0] pre_act_slots;  // through tRP, at least the reopen distance
  input wire pre_act_block;
  input wire [TIMER_W-1:0] rfcpb_slots;
  input wire rfcpb_block;
  input wire [SLOTS*TIMER_W-1:0] col_pre_slots;  // [slot], tRTP or write to PRE
  input wire [SLOTS-1:0] col_pre_block;
  input wire [SLOTS*ACT_W-1:0] col_act_slots;  // [slot], through the precharge and tRP
  input wire [SLOTS-1:0] col_act_block;

  // STATE AFTER THIS CLOCK
  output wire open_next;
  output wire [ROW_W-1:0] row_next;
  output wire act_ready;  // ACT and REFpb timing
  output wire pre_ready;  // PRE timing, or internal precharge done
  output wire [SLOTS-1:0] col_ready;  // tRCD per slot

  // THE SAME FROM REGISTERS ALONE, FOR A BANK NO COMMAND TOUCHES
  output wire idle_aged;
  output wire pre_ready_aged;
  output wire refresh_aged;  // a REFpb still runs
  output wire unknown;  // no ACT, PRE, PREA or REFpb since reset

  reg open_q;
  reg [ROW_W-1:0] row_q;
  reg refresh_q;

  wire close;
  wire pre_any;
  wire col_any;
  wire col_slot;

  wire pre_load_valid;
  wire [TIMER_W-1:0] pre_load_slots;
  wire pre_load_hold;

  wire precharge_start;
  reg unknown_q;
  wire refresh_busy;
  wire act_ready_aged;
  wire act_load_valid;
  wire [ACT_W-1:0] act_load_slots;
  wire act_load_hold;
  wire [ACT_W-1:0] rfcpb_act_slots;
  // No timer count feeds another timer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] rcd_ready_aged;
  wire [TIMER_W-1:0] pre_count_next;
  wire [ACT_W-1:0] act_count_next;
  wire [TIMER_W-1:0] rcd_count_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // ROW STATE
  // The scheduler never sends two commands to one bank in a clock, so the
  // hold bits below are ORed over the commands instead of taken in priority.
  assign col_any = |cmd_col;
  assign col_slot = cmd_col[1];
  assign pre_any = cmd_pre | (cmd_prea & open_q);
  assign close = pre_any | (|(cmd_col & cmd_col_ap));
  assign open_next = cmd_act | (open_q & ~close);
  assign row_next = cmd_act ? cmd_row : row_q;

  // PRECHARGE TIMER
  assign pre_load_valid = cmd_act | col_any;
  assign pre_load_slots = cmd_act ? ras_slots : col_pre_slots[col_slot*TIMER_W+:TIMER_W];
  assign pre_load_hold = (cmd_act & ras_block) | (|(cmd_col & col_pre_block));

  rsd_bank_timer #(
      .TIMER_W(TIMER_W),
      .READY_SLOTS(1)
  ) u_pre_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(pre_load_valid),
      .load_slots(pre_load_slots),
      .load_hold(pre_load_hold),
      .count_next(pre_count_next),
      .ready_aged(pre_ready_aged),
      .ready(pre_ready)
  );

  // ACTIVATE TIMER
  // Every column loads its limit through the precharge and tRP, and the ACT
  // loads tRAS plus tRP beside tRC, so the start of an auto-precharge is
  // never rounded on its own. A load while the row stays open is harmless
  // because a later PRE must wait out the same limit less tRP.
  assign rfcpb_act_slots = {{(ACT_W - TIMER_W) {1'b0}}, rfcpb_slots};

  // After a reset the DRAM can still hold a bank open that the controller takes as closed, so
  // a PREA starts tRP on a bank that no command has touched since the reset.
  assign precharge_start = pre_any | (cmd_prea & unknown_q);
  assign act_load_valid = cmd_act | precharge_start | cmd_refpb | col_any;
  assign act_load_slots = cmd_act ? act_act_slots : precharge_start ? pre_act_slots :
      cmd_refpb ? rfcpb_act_slots : col_act_slots[col_slot*ACT_W+:ACT_W];
  assign act_load_hold = (cmd_act & act_act_block) | (precharge_start & pre_act_block) |
      (cmd_refpb & rfcpb_block) | (|(cmd_col & col_act_block));

  rsd_bank_timer #(
      .TIMER_W(ACT_W),
      .READY_SLOTS(1)
  ) u_act_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(act_load_valid),
      .load_slots(act_load_slots),
      .load_hold(act_load_hold),
      .count_next(act_count_next),
      .ready_aged(act_ready_aged),
      .ready(act_ready)
  );

  // COLUMN TIMER
  rsd_bank_timer #(
      .TIMER_W(TIMER_W),
      .READY_SLOTS(SLOTS)
  ) u_rcd_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(cmd_act),
      .load_slots(rcd_slots),
      .load_hold({SLOTS{cmd_act}} & rcd_block),
      .count_next(rcd_count_next),
      .ready_aged(rcd_ready_aged),
      .ready(col_ready)
  );

  // REFRESH IN PROGRESS
  assign refresh_busy = (cmd_refpb | refresh_q) & ~act_ready;

  assign idle_aged = ~open_q & act_ready_aged;
  assign refresh_aged = refresh_q & ~act_ready_aged;
  assign unknown = unknown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      row_q <= {ROW_W{1'b0}};
      refresh_q <= 1'b0;
      unknown_q <= 1'b1;
    end else begin
      open_q <= open_next;
      row_q <= row_next;
      refresh_q <= refresh_busy;
      if (cmd_act | cmd_pre | cmd_prea | cmd_refpb) unknown_q <= 1'b0;
    end
  end

endmodule
