// Return tag FIFO that pairs read data from the PHY with its entry and column.
module rsd_rq_ret #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    sc_col_valid,
    sc_col_write,
    sc_col_entry,
    sc_col_pos,
    phy_rdata_valid,
    ret_valid,
    ret_entry,
    ret_pos,
    ret_empty
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer SLOTS = RSD_NUM_SLOTS;
  localparam integer TAG_W = 1 + ENTRY_W + RSD_POS_W;  // {valid, entry, position}
  localparam integer PAIR_W = SLOTS * TAG_W;
  localparam integer FIFO_DEPTH = RSD_RET_FIFO_DEPTH;
  localparam integer PTR_W = $clog2(FIFO_DEPTH);

  input wire clk;
  input wire rst_n;

  // READS ON THE PORT
  input wire [SLOTS-1:0] sc_col_valid;
  input wire [SLOTS-1:0] sc_col_write;
  input wire [SLOTS*ENTRY_W-1:0] sc_col_entry;
  input wire [SLOTS*RSD_POS_W-1:0] sc_col_pos;

  // READ DATA
  input wire [SLOTS-1:0] phy_rdata_valid;
  output wire [SLOTS-1:0] ret_valid;
  output wire [SLOTS*ENTRY_W-1:0] ret_entry;
  output wire [SLOTS*RSD_POS_W-1:0] ret_pos;

  // OCCUPANCY
  output wire ret_empty;

  // PUSH AND POP
  wire [SLOTS-1:0] push_slot;
  wire push;
  wire pop;
  reg [PAIR_W-1:0] push_pair;
  integer slot;

  assign push_slot = sc_col_valid & ~sc_col_write;
  assign push = |push_slot;
  assign pop = |phy_rdata_valid;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      push_pair[slot*TAG_W+:TAG_W] = {
        push_slot[slot], sc_col_entry[slot*ENTRY_W+:ENTRY_W], sc_col_pos[slot*RSD_POS_W+:RSD_POS_W]
      };
    end
  end

  // STORAGE
  // The pairs stay in flops (RSD_RET_FIFO_DEPTH pairs of a few bits).
  reg [FIFO_DEPTH*PAIR_W-1:0] pairs_q;
  reg [PTR_W-1:0] write_ptr_q;
  reg [PTR_W-1:0] read_ptr_q;
  reg [PTR_W:0] count_q;
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_q <= {FIFO_DEPTH * PAIR_W{1'b0}};
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      count_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        for (index = 0; index < FIFO_DEPTH; index = index + 1) begin
          if (write_ptr_q == index[PTR_W-1:0]) begin
            pairs_q[index*PAIR_W+:PAIR_W] <= push_pair;
          end
        end
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // HEAD
  reg [PAIR_W-1:0] head_pair;

  always @(*) begin
    head_pair = {PAIR_W{1'b0}};
    for (index = 0; index < FIFO_DEPTH; index = index + 1) begin
      if (read_ptr_q == index[PTR_W-1:0]) begin
        head_pair = pairs_q[index*PAIR_W+:PAIR_W];
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_slot
      assign ret_valid[lane] = phy_rdata_valid[lane] && head_pair[lane*TAG_W+TAG_W-1];
      assign ret_entry[lane*ENTRY_W+:ENTRY_W] = head_pair[lane*TAG_W+RSD_POS_W+:ENTRY_W];
      assign ret_pos[lane*RSD_POS_W+:RSD_POS_W] = head_pair[lane*TAG_W+:RSD_POS_W];
    end
  endgenerate

  assign ret_empty = count_q == {(PTR_W + 1) {1'b0}};

endmodule
