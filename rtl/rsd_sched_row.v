// Row slot choice of the scheduler, merging refresh, init and queue requests.
module rsd_sched_row #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15
) (
    clk,
    rst_n,
    init_stop,
    ref_req_valid,
    ref_req_cmd,
    ref_req_bank,
    ref_req_forced,
    init_req_valid,
    init_req_cmd,
    init_req_mr,
    init_req_value,
    urgent_row_s1,
    rd_act_stop,
    wr_act_stop,
    bk_open,
    bk_act_ok,
    bk_pre_ok,
    bk_refpb_ok,
    bk_prea_ok,
    bk_refab_ok,
    bk_mrs_ok,
    bk_sre_ok,
    bk_srx_ok,
    row_valid_s2,
    row_act_s2,
    row_bank_s2,
    row_row_s2,
    row_urgent_s2,
    row_entry_s2,
    row_write_s2,
    rd_pre_s1,
    rd_bank_s1,
    wr_pre_s1,
    wr_bank_s1,
    idle_valid_s2,
    idle_bank_s2,
    row_next_pre,
    row_next_prea,
    row_next_bank,
    row_cancel,
    col_hold_all,
    col_hold_bank,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_row_mr,
    sc_row_value,
    sc_ref_ack,
    sc_init_ack,
    sc_row_urgent_act,
    sc_row_write,
    sc_row_entry
);

  `include "rsd_defs.vh"

  localparam integer NUM_CODES = 1 << RSD_BANK_W;
  localparam integer NUM_ROW_CANDS = 4;  // one per bank group
  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire init_stop;

  // REFRESH AND INIT REQUESTS
  input wire ref_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] ref_req_cmd;
  input wire [RSD_BANK_W-1:0] ref_req_bank;
  input wire ref_req_forced;
  input wire init_req_valid;
  input wire [RSD_ROW_CMD_W-1:0] init_req_cmd;
  input wire [RSD_MR_NUM_W-1:0] init_req_mr;
  input wire [RSD_MR_VALUE_W-1:0] init_req_value;
  input wire urgent_row_s1;  // an urgent entry needs an ACT or a PRE
  input wire rd_act_stop;  // no urgent read ACT, the next clock is write mode
  input wire wr_act_stop;

  // BANK STATE AND LEGALITY
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS-1:0] bk_act_ok;
  input wire [NUM_BANKS-1:0] bk_pre_ok;
  input wire [NUM_BANKS-1:0] bk_refpb_ok;
  input wire bk_prea_ok;
  input wire bk_refab_ok;
  input wire bk_mrs_ok;
  input wire bk_sre_ok;
  input wire bk_srx_ok;

  // QUEUE ROW CANDIDATES FROM STAGE 2
  input wire [NUM_ROW_CANDS-1:0] row_valid_s2;
  input wire [NUM_ROW_CANDS-1:0] row_act_s2;
  input wire [NUM_ROW_CANDS*RSD_BANK_W-1:0] row_bank_s2;
  input wire [NUM_ROW_CANDS*ROW_W-1:0] row_row_s2;
  input wire [NUM_ROW_CANDS-1:0] row_urgent_s2;
  input wire [NUM_ROW_CANDS*ENTRY_W-1:0] row_entry_s2;
  input wire [NUM_ROW_CANDS-1:0] row_write_s2;
  input wire idle_valid_s2;
  input wire [RSD_BANK_W-1:0] idle_bank_s2;

  // STAGE-1 PRE FLAGS, A CLOCK NEWER THAN STAGE 2
  input wire [QUEUE_DEPTH-1:0] rd_pre_s1;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] rd_bank_s1;
  input wire [QUEUE_DEPTH-1:0] wr_pre_s1;
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] wr_bank_s1;

  // ROW COMMAND AGAINST THE COLUMNS OF THE SAME CLOCK
  output wire row_next_pre;
  output wire row_next_prea;
  output reg [RSD_BANK_W-1:0] row_next_bank;
  input wire row_cancel;  // a column goes to the bank of the PRE, or beside the PREA
  output wire col_hold_all;
  output wire col_hold_bank;  // no column to ref_req_bank

  // PHY ROW SLOT
  output reg sc_row_valid;
  output reg [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  output reg [RSD_BANK_W-1:0] sc_row_bank;
  output reg [ROW_W-1:0] sc_row_row;
  output reg [RSD_MR_NUM_W-1:0] sc_row_mr;
  output reg [RSD_MR_VALUE_W-1:0] sc_row_value;
  output reg sc_ref_ack;
  output reg sc_init_ack;

  // QUEUE ENTRY OF AN URGENT ACT ON THE ROW SLOT
  output reg sc_row_urgent_act;
  output reg sc_row_write;
  output reg [ENTRY_W-1:0] sc_row_entry;

  // BANK FLAGS OVER ALL BANK CODES
  wire [NUM_CODES-1:0] open_pad;
  wire [NUM_CODES-1:0] act_ok_pad;
  wire [NUM_CODES-1:0] pre_ok_pad;
  wire [NUM_CODES-1:0] refpb_ok_pad;

  assign open_pad = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_open};
  assign act_ok_pad = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_act_ok};
  assign pre_ok_pad = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_pre_ok};
  assign refpb_ok_pad = {{(NUM_CODES - NUM_BANKS) {1'b0}}, bk_refpb_ok};

  // Live legality of the requested row commands
  reg ref_legal;
  reg init_legal;

  always @* begin
    case (ref_req_cmd)
      RSD_CMD_ACT: ref_legal = act_ok_pad[ref_req_bank];
      RSD_CMD_PRE: ref_legal = pre_ok_pad[ref_req_bank];
      RSD_CMD_PREA: ref_legal = bk_prea_ok;
      RSD_CMD_REFPB: ref_legal = refpb_ok_pad[ref_req_bank];
      RSD_CMD_REFAB: ref_legal = bk_refab_ok;
      RSD_CMD_MRS: ref_legal = bk_mrs_ok;
      RSD_CMD_SRE: ref_legal = bk_sre_ok;
      default: ref_legal = bk_srx_ok;
    endcase
    case (init_req_cmd)
      RSD_CMD_PREA: init_legal = bk_prea_ok;
      RSD_CMD_REFAB: init_legal = bk_refab_ok;
      RSD_CMD_MRS: init_legal = bk_mrs_ok;
      default: init_legal = 1'b0;
    endcase
  end

  // Forced refresh holds
  // A forced refresh keeps new ACTs away from its banks, and a forced PRE or
  // PREA keeps columns away, because a row-hit stream would otherwise push the
  // precharge out for as long as it lasts.
  wire forced_req;
  wire forced_all;
  wire act_hold_all;
  wire act_hold_bank;

  assign forced_req = ref_req_valid & ref_req_forced;
  assign forced_all = (ref_req_cmd == RSD_CMD_PREA) | (ref_req_cmd == RSD_CMD_REFAB) |
      (ref_req_cmd == RSD_CMD_SRE);
  assign act_hold_all = forced_req & forced_all;
  assign act_hold_bank = forced_req & ((ref_req_cmd == RSD_CMD_PRE) |
      (ref_req_cmd == RSD_CMD_REFPB));
  assign col_hold_all = forced_req & (ref_req_cmd == RSD_CMD_PREA);
  assign col_hold_bank = forced_req & (ref_req_cmd == RSD_CMD_PRE);

  // Entry row candidates
  // The first legal candidate in stage 2's order is taken, an urgent one first.
  // A PRE candidate comes from the queue state of two clocks ago, whose hit bits do
  // not yet show a row opened in that clock, so the PRE could close that row before
  // its first column. It goes out only while its entry still asks for the PRE in the
  // stage-1 registers, which are a clock newer and include that ACT. Any later ACT
  // needs the bank closed in one of the two views, which rules out both PREs.
  reg [NUM_ROW_CANDS-1:0] row_legal;
  reg [NUM_ROW_CANDS-1:0] row_pre_still;
  reg [RSD_BANK_W-1:0] row_cand_bank;
  reg [ENTRY_W-1:0] row_cand_entry;
  reg entry_urgent_go;
  reg entry_go;
  reg entry_act;
  reg [RSD_BANK_W-1:0] entry_bank;
  reg [ROW_W-1:0] entry_row;
  reg entry_write;
  reg [ENTRY_W-1:0] entry_index;
  integer row_cand;

  always @* begin
    for (row_cand = 0; row_cand < NUM_ROW_CANDS; row_cand = row_cand + 1) begin
      row_cand_bank = row_bank_s2[row_cand*RSD_BANK_W+:RSD_BANK_W];
      row_cand_entry = row_entry_s2[row_cand*ENTRY_W+:ENTRY_W];
      row_pre_still[row_cand] = row_write_s2[row_cand] ?
          wr_pre_s1[row_cand_entry] &
          (wr_bank_s1[row_cand_entry*RSD_BANK_W+:RSD_BANK_W] == row_cand_bank) :
          rd_pre_s1[row_cand_entry] &
          (rd_bank_s1[row_cand_entry*RSD_BANK_W+:RSD_BANK_W] == row_cand_bank);
      row_legal[row_cand] = row_valid_s2[row_cand] & ~init_stop &
          (row_act_s2[row_cand] ?
           act_ok_pad[row_cand_bank] & ~open_pad[row_cand_bank] & ~act_hold_all &
           ~(act_hold_bank & (row_cand_bank == ref_req_bank)) &
           ~(row_urgent_s2[row_cand] & (row_write_s2[row_cand] ? wr_act_stop : rd_act_stop)) :
           pre_ok_pad[row_cand_bank] & open_pad[row_cand_bank] & row_pre_still[row_cand]);
    end
    entry_urgent_go = 1'b0;
    entry_go = 1'b0;
    entry_act = 1'b0;
    entry_bank = {RSD_BANK_W{1'b0}};
    entry_row = {ROW_W{1'b0}};
    entry_write = 1'b0;
    entry_index = {ENTRY_W{1'b0}};
    for (row_cand = NUM_ROW_CANDS - 1; row_cand >= 0; row_cand = row_cand - 1) begin
      if (row_legal[row_cand]) begin
        entry_go    = 1'b1;
        entry_act   = row_act_s2[row_cand];
        entry_bank  = row_bank_s2[row_cand*RSD_BANK_W+:RSD_BANK_W];
        entry_row   = row_row_s2[row_cand*ROW_W+:ROW_W];
        entry_write = row_write_s2[row_cand];
        entry_index = row_entry_s2[row_cand*ENTRY_W+:ENTRY_W];
      end
    end
    for (row_cand = NUM_ROW_CANDS - 1; row_cand >= 0; row_cand = row_cand - 1) begin
      if (row_legal[row_cand] && row_urgent_s2[row_cand]) begin
        entry_urgent_go = 1'b1;
        entry_act = row_act_s2[row_cand];
        entry_bank = row_bank_s2[row_cand*RSD_BANK_W+:RSD_BANK_W];
        entry_row = row_row_s2[row_cand*ROW_W+:ROW_W];
        entry_write = row_write_s2[row_cand];
        entry_index = row_entry_s2[row_cand*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Row slot choice
  // A request stays valid in the clock of its ack, so it is masked for that clock.
  wire ref_go;
  wire init_go;
  wire forced_go;
  wire idle_go;
  reg row_next_valid;
  reg [RSD_ROW_CMD_W-1:0] row_next_cmd;
  reg [ROW_W-1:0] row_next_row;
  reg [RSD_MR_NUM_W-1:0] row_next_mr;
  reg [RSD_MR_VALUE_W-1:0] row_next_value;
  reg ref_ack_next;
  reg init_ack_next;
  reg urgent_act_next;

  // A waiting init request holds back unforced refresh, which could otherwise
  // keep some bank busy and starve an MRS forever. An urgent entry that needs a
  // row command holds it back for the same reason.
  assign ref_go = ref_req_valid & ~sc_ref_ack & ref_legal &
      (ref_req_forced | (~init_req_valid & ~urgent_row_s1));
  assign init_go = init_req_valid & ~sc_init_ack & init_legal;
  assign forced_go = ref_go & ref_req_forced;
  assign idle_go = idle_valid_s2 & ~init_stop & pre_ok_pad[idle_bank_s2] & open_pad[idle_bank_s2];

  always @* begin
    row_next_valid = 1'b0;
    row_next_cmd = RSD_CMD_ACT;
    row_next_bank = {RSD_BANK_W{1'b0}};
    row_next_row = {ROW_W{1'b0}};
    row_next_mr = {RSD_MR_NUM_W{1'b0}};
    row_next_value = {RSD_MR_VALUE_W{1'b0}};
    ref_ack_next = 1'b0;
    init_ack_next = 1'b0;
    urgent_act_next = 1'b0;
    if (forced_go || (ref_go && !entry_go && !init_go)) begin
      row_next_valid = 1'b1;
      row_next_cmd   = ref_req_cmd;
      row_next_bank  = ref_req_bank;
      ref_ack_next   = 1'b1;
    end else if (entry_urgent_go || (entry_go && !init_go)) begin
      row_next_valid = 1'b1;
      row_next_cmd = entry_act ? RSD_CMD_ACT : RSD_CMD_PRE;
      row_next_bank = entry_bank;
      row_next_row = entry_row;
      urgent_act_next = entry_urgent_go & entry_act;
    end else if (init_go) begin
      row_next_valid = 1'b1;
      row_next_cmd = init_req_cmd;
      row_next_mr = init_req_mr;
      row_next_value = init_req_value;
      init_ack_next = 1'b1;
    end else if (idle_go) begin
      row_next_valid = 1'b1;
      row_next_cmd   = RSD_CMD_PRE;
      row_next_bank  = idle_bank_s2;
    end
  end

  // Columns of the same clock
  // A column wins over a PRE to its bank or a PREA, which then waits. A forced
  // PRE or PREA never meets a column, because col_hold_bank and col_hold_all
  // keep the columns away.
  assign row_next_pre  = row_next_valid & (row_next_cmd == RSD_CMD_PRE);
  assign row_next_prea = row_next_valid & (row_next_cmd == RSD_CMD_PREA);

  // ROW SLOT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_row_valid <= 1'b0;
      sc_row_cmd   <= RSD_CMD_ACT;
      sc_row_bank  <= {RSD_BANK_W{1'b0}};
      sc_row_row   <= {ROW_W{1'b0}};
      sc_row_mr    <= {RSD_MR_NUM_W{1'b0}};
      sc_row_value <= {RSD_MR_VALUE_W{1'b0}};
      sc_ref_ack   <= 1'b0;
      sc_init_ack  <= 1'b0;
      sc_row_urgent_act <= 1'b0;
      sc_row_write <= 1'b0;
      sc_row_entry <= {ENTRY_W{1'b0}};
    end else begin
      sc_row_valid <= row_next_valid & ~row_cancel;
      sc_row_cmd   <= row_next_cmd;
      sc_row_bank  <= row_next_bank;
      sc_row_row   <= row_next_row;
      sc_row_mr    <= row_next_mr;
      sc_row_value <= row_next_value;
      sc_ref_ack   <= ref_ack_next & ~row_cancel;
      sc_init_ack  <= init_ack_next & ~row_cancel;
      sc_row_urgent_act <= urgent_act_next & ~row_cancel;
      sc_row_write <= entry_write;
      sc_row_entry <= entry_index;
    end
  end

endmodule
