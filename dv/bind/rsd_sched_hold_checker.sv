module rsd_sched_hold_checker (
    input logic clk,
    input logic rst_n,
    input logic ref_req_valid,
    input logic [2:0] ref_req_cmd,
    input logic [5:0] ref_req_bank,
    input logic ref_req_forced,
    input logic [1:0] sc_col_valid,
    input logic [11:0] sc_col_bank
);

  localparam logic [2:0] CMD_PRE = 3'd1;
  localparam logic [2:0] CMD_PREA = 3'd2;

  // FORCED REFRESH KEEPS COLUMNS AWAY
  // A column picked in the clock of a forced PRE request reaches the port one clock later, so the
  // port of the next clock must not name the bank of the request, nor any bank after a forced PREA.
  logic forced_pre_q;
  logic forced_prea_q;
  logic [5:0] forced_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_pre_q  <= 1'b0;
      forced_prea_q <= 1'b0;
      forced_bank_q <= '0;
    end else begin
      forced_pre_q  <= ref_req_valid && ref_req_forced && ref_req_cmd == CMD_PRE;
      forced_prea_q <= ref_req_valid && ref_req_forced && ref_req_cmd == CMD_PREA;
      forced_bank_q <= ref_req_bank;
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_forced_pre_no_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(forced_pre_q && sc_col_valid[slot] && sc_col_bank[slot*6+:6] == forced_bank_q));
  end

  a_forced_prea_no_column :
  assert property (@(posedge clk) disable iff (!rst_n) !(forced_prea_q && |sc_col_valid));

endmodule

bind rsd_sched rsd_sched_hold_checker u_rsd_sched_hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ref_req_valid(ref_req_valid),
    .ref_req_cmd(ref_req_cmd),
    .ref_req_bank(ref_req_bank),
    .ref_req_forced(ref_req_forced),
    .sc_col_valid(sc_col_valid),
    .sc_col_bank(sc_col_bank)
);
