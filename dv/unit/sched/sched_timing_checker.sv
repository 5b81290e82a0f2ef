module sched_timing_checker #(
    parameter int NUM_BANKS = 48,
    parameter int ROW_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic sc_row_valid,
    input logic [2:0] sc_row_cmd,
    input logic [5:0] sc_row_bank,
    input logic [ROW_W-1:0] sc_row_row,
    input logic [1:0] sc_col_valid,
    input logic [1:0] sc_col_write,
    input logic [1:0] sc_col_ap,
    input logic [11:0] sc_col_bank,
    input logic [9:0] sc_col_col,
    input longint t_ras_ps,  // tRAS as programmed into rsd_bank
    input longint t_rcd_ps
);

  `include "rsd_defs.vh"
  `include "rsd_timing.vh"

  localparam longint NEVER = -10_000_000;

  int errors;
  string first_error;
  longint commands;

  // SHADOW STATE IN PICOSECONDS
  bit open[NUM_BANKS];
  int row_of[NUM_BANKS];
  longint act_ps[NUM_BANKS];
  longint precharge_ps[NUM_BANKS];
  longint rd_ps[NUM_BANKS];
  longint wr_ps[NUM_BANKS];
  longint refpb_ps[NUM_BANKS];
  longint group_act_ps[4];
  longint group_col_ps[4];
  longint group_wr_ps[4];
  longint chan_act_ps[4];
  longint chan_col_ps;
  longint chan_rd_ps;
  longint chan_wr_ps;
  longint refab_ps;
  longint last_refpb_ps;
  int last_refpb_bank;
  longint mrs_ps;
  longint clock_count;

  function automatic int group_of(int bank);
    return (bank >> RSD_BA_W) & 3;
  endfunction

  function automatic void fail(string what, longint now);
    string text;
    text = $sformatf("%s at %0d ps", what, now);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 10) $display("timing error: %s", text);
  endfunction

  function automatic void need(bit ok, string what, longint now);
    if (!ok) fail(what, now);
  endfunction

  function automatic void check_pre(int b, longint now);
    need(now - act_ps[b] >= t_ras_ps, $sformatf("tRAS bank %0d", b), now);
    need(now - rd_ps[b] >= RSD_TRTP_PS, $sformatf("tRTP bank %0d", b), now);
    need(now - wr_ps[b] >= RSD_TWR2PRE_PS, $sformatf("write recovery bank %0d", b), now);
    need(now - mrs_ps >= RSD_TMRD_PS, "tMRD before PRE", now);
  endfunction

  function automatic void close_bank(int b, longint at);
    open[b] = 0;
    precharge_ps[b] = at;
  endfunction

  function automatic bit idle(int b, longint now);
    return !open[b] && precharge_ps[b] <= now && now - precharge_ps[b] >= RSD_TRP_PS;
  endfunction

  initial begin
    errors = 0;
    first_error = "";
    commands = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clock_count = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b] = 0;
        row_of[b] = 0;
        act_ps[b] = NEVER;
        precharge_ps[b] = NEVER;
        rd_ps[b] = NEVER;
        wr_ps[b] = NEVER;
        refpb_ps[b] = NEVER;
      end
      for (int g = 0; g < 4; g++) begin
        group_act_ps[g] = NEVER;
        group_col_ps[g] = NEVER;
        group_wr_ps[g]  = NEVER;
        chan_act_ps[g]  = NEVER;
      end
      chan_col_ps = NEVER;
      chan_rd_ps = NEVER;
      chan_wr_ps = NEVER;
      refab_ps = NEVER;
      last_refpb_ps = NEVER;
      last_refpb_bank = -1;
      mrs_ps = NEVER;
    end else begin
      longint row_at;
      clock_count++;
      row_at = 2 * clock_count * RSD_SLOT_PS;

      // Same-clock rules
      if (sc_col_valid == 2'b11) begin
        commands++;
        need(sc_col_write[0] == sc_col_write[1], "mixed directions in one clock", row_at);
        need(group_of(sc_col_bank[5:0]) != group_of(sc_col_bank[11:6]),
             "two columns in one bank group", row_at);
        need(sc_col_col[1:0] != sc_col_col[6:5], "two columns at one position", row_at);
      end
      if (sc_row_valid && (sc_col_valid != 0)) begin
        if (sc_row_cmd inside {RSD_CMD_PREA, RSD_CMD_REFAB, RSD_CMD_MRS, RSD_CMD_SRE, RSD_CMD_SRX})
          fail("column beside an all-bank command", row_at);
        for (int s = 0; s < 2; s++) begin
          if (sc_col_valid[s] && sc_col_bank[s*6+:6] == sc_row_bank &&
              sc_row_cmd inside {RSD_CMD_ACT, RSD_CMD_PRE, RSD_CMD_REFPB})
            fail("column beside a row command to its bank", row_at);
        end
      end

      // Row command at slot 0
      if (sc_row_valid) begin
        int b;
        int g;
        longint now;
        now = row_at;
        b   = sc_row_bank;
        g   = group_of(b);
        commands++;
        case (sc_row_cmd)
          RSD_CMD_ACT: begin
            need(b < NUM_BANKS, "ACT to a missing bank", now);
            need(idle(b, now), $sformatf("ACT to bank %0d not precharged", b), now);
            need(now - act_ps[b] >= RSD_TRC_PS, $sformatf("tRC bank %0d", b), now);
            need(now - chan_act_ps[0] >= RSD_TRRDS_PS, "tRRDS", now);
            need(now - group_act_ps[g] >= RSD_TRRDL_PS, "tRRDL", now);
            need(now - chan_act_ps[3] >= RSD_TFAW_PS, "tFAW", now);
            need(now - refpb_ps[b] >= RSD_TRFCPB_PS, $sformatf("tRFCpb bank %0d", b), now);
            need(now - refab_ps >= RSD_TRFCAB_PS, "tRFCab before ACT", now);
            need(last_refpb_bank == b || now - last_refpb_ps >= RSD_TRREFD_PS, "tRREFD before ACT",
                 now);
            need(now - mrs_ps >= RSD_TMRD_PS, "tMRD before ACT", now);
            open[b] = 1;
            row_of[b] = sc_row_row;
            act_ps[b] = now;
            group_act_ps[g] = now;
            for (int k = 3; k > 0; k--) chan_act_ps[k] = chan_act_ps[k-1];
            chan_act_ps[0] = now;
          end
          RSD_CMD_PRE: begin
            need(open[b], $sformatf("PRE to closed bank %0d", b), now);
            check_pre(b, now);
            close_bank(b, now);
          end
          RSD_CMD_PREA: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              if (open[k]) begin
                check_pre(k, now);
                close_bank(k, now);
              end
            end
          end
          RSD_CMD_REFPB: begin
            need(idle(b, now), $sformatf("REFpb to bank %0d not precharged", b), now);
            need(now - refpb_ps[b] >= RSD_TRFCPB_PS, "tRFCpb before REFpb", now);
            need(now - refab_ps >= RSD_TRFCAB_PS, "tRFCab before REFpb", now);
            need(last_refpb_bank == b || now - last_refpb_ps >= RSD_TRREFD_PS, "tRREFD", now);
            refpb_ps[b] = now;
            last_refpb_ps = now;
            last_refpb_bank = b;
          end
          RSD_CMD_REFAB, RSD_CMD_MRS: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              need(idle(k, now), $sformatf("all-bank command with bank %0d busy", k), now);
              need(now - refpb_ps[k] >= RSD_TRFCPB_PS, "tRFCpb before all-bank command", now);
            end
            need(now - refab_ps >= RSD_TRFCAB_PS, "tRFCab before all-bank command", now);
            need(now - mrs_ps >= RSD_TMRD_PS, "tMRD before all-bank command", now);
            if (sc_row_cmd == RSD_CMD_REFAB) refab_ps = now;
            else mrs_ps = now;
          end
          default: fail("unexpected row command", now);
        endcase
      end

      // Column commands at slot 0 and slot 1
      for (int s = 0; s < 2; s++) begin
        if (sc_col_valid[s]) begin
          int b;
          int g;
          longint now;
          now = row_at + s * RSD_SLOT_PS;
          b   = sc_col_bank[s*6+:6];
          g   = group_of(b);
          commands++;
          need(b < NUM_BANKS && open[b], $sformatf("column to closed bank %0d", b), now);
          need(now - act_ps[b] >= t_rcd_ps, $sformatf("tRCD bank %0d", b), now);
          need(now - group_col_ps[g] >= RSD_TCCDL_PS, "tCCDL", now);
          need(now - chan_col_ps >= RSD_TCCDS_PS, "tCCDS", now);
          need(now - mrs_ps >= RSD_TMRD_PS, "tMRD before column", now);
          if (sc_col_write[s]) begin
            need(now - chan_rd_ps >= RSD_TRD2WR_PS, "read to write", now);
            wr_ps[b] = now;
            group_wr_ps[g] = now;
            chan_wr_ps = now;
          end else begin
            need(now - group_wr_ps[g] >= RSD_TWR2RDL_PS, "write to read, same group", now);
            need(now - chan_wr_ps >= RSD_TWR2RDS_PS, "write to read", now);
            rd_ps[b]   = now;
            chan_rd_ps = now;
          end
          group_col_ps[g] = now;
          chan_col_ps = now;
          if (sc_col_ap[s]) begin
            longint start;
            start = now + (sc_col_write[s] ? RSD_TWR2PRE_PS : RSD_TRTP_PS);
            if (act_ps[b] + t_ras_ps > start) start = act_ps[b] + t_ras_ps;
            close_bank(b, start);
          end
        end
      end
    end
  end

endmodule
