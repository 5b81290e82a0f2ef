// Row-hit bits of one queue, kept up to date from the commands on the port.
module rsd_rq_hit #(
    parameter integer NUM_BANKS = 48,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15,
    parameter integer LANES = 1
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_entry,
    alloc_bank,
    alloc_row,
    entry_bank,
    entry_row,
    bk_open,
    bk_row,
    sc_row_valid,
    sc_row_cmd,
    sc_row_bank,
    sc_row_row,
    sc_col_valid,
    sc_col_ap,
    sc_col_bank,
    hit
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // ALLOCATION LOOKUP
  input wire [LANES-1:0] alloc_valid;
  input wire [LANES*ENTRY_W-1:0] alloc_entry;
  input wire [LANES*RSD_BANK_W-1:0] alloc_bank;
  input wire [LANES*ROW_W-1:0] alloc_row;

  // ENTRY FIELDS
  input wire [QUEUE_DEPTH*RSD_BANK_W-1:0] entry_bank;
  input wire [QUEUE_DEPTH*ROW_W-1:0] entry_row;

  // BANK STATE AFTER THIS CLOCK'S COMMANDS
  input wire [NUM_BANKS-1:0] bk_open;
  input wire [NUM_BANKS*ROW_W-1:0] bk_row;

  // COMMANDS ON THE PORT
  input wire sc_row_valid;
  input wire [RSD_ROW_CMD_W-1:0] sc_row_cmd;
  input wire [RSD_BANK_W-1:0] sc_row_bank;
  input wire [ROW_W-1:0] sc_row_row;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_valid;
  input wire [RSD_NUM_SLOTS-1:0] sc_col_ap;
  input wire [RSD_NUM_SLOTS*RSD_BANK_W-1:0] sc_col_bank;

  output wire [QUEUE_DEPTH-1:0] hit;

  // ROW COMMAND DECODE
  wire row_act;
  wire row_close_bank;
  wire row_close_all;

  assign row_act = sc_row_valid && (sc_row_cmd == RSD_CMD_ACT);
  assign row_close_bank = sc_row_valid && ((sc_row_cmd == RSD_CMD_PRE) || (sc_row_cmd == RSD_CMD_REFPB));
  assign row_close_all = sc_row_valid && ((sc_row_cmd == RSD_CMD_PREA) || (sc_row_cmd == RSD_CMD_REFAB) ||
                                          (sc_row_cmd == RSD_CMD_SRE));

  // ALLOCATION LOOKUP
  reg [LANES-1:0] lookup_hit;
  integer lane;
  integer bank;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lookup_hit[lane] = 1'b0;
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (alloc_bank[lane*RSD_BANK_W+:RSD_BANK_W] == bank[RSD_BANK_W-1:0]) begin
          lookup_hit[lane] = bk_open[bank] && (bk_row[bank*ROW_W+:ROW_W] == alloc_row[lane*ROW_W+:ROW_W]);
        end
      end
    end
  end

  // HIT BITS
  reg [QUEUE_DEPTH-1:0] hit_q;
  reg [QUEUE_DEPTH-1:0] hit_d;
  integer entry;
  integer slot;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      hit_d[entry] = hit_q[entry];
      if (row_act && (entry_bank[entry*RSD_BANK_W+:RSD_BANK_W] == sc_row_bank)) begin
        hit_d[entry] = entry_row[entry*ROW_W+:ROW_W] == sc_row_row;
      end
      if (row_close_all || (row_close_bank && (entry_bank[entry*RSD_BANK_W+:RSD_BANK_W] == sc_row_bank))) begin
        hit_d[entry] = 1'b0;
      end
      for (slot = 0; slot < RSD_NUM_SLOTS; slot = slot + 1) begin
        if (sc_col_valid[slot] && sc_col_ap[slot] &&
            (entry_bank[entry*RSD_BANK_W+:RSD_BANK_W] == sc_col_bank[slot*RSD_BANK_W+:RSD_BANK_W])) begin
          hit_d[entry] = 1'b0;
        end
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (alloc_valid[lane] && (alloc_entry[lane*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
          hit_d[entry] = lookup_hit[lane];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= {QUEUE_DEPTH{1'b0}};
    end else begin
      hit_q <= hit_d;
    end
  end

  assign hit = hit_q;

endmodule
