// Read entry state, forwarding sources and read entry release.
module rsd_rq_rdent #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15,
    parameter integer LANES = 2
) (
    clk,
    rst_n,
    rd_take,
    rd_entry,
    axi_rd_bank,
    axi_rd_row,
    axi_rd_chunk,
    axi_rd_mask,
    rmw_take,
    rmw_rentry,
    rmw_bank,
    rmw_row,
    rmw_chunk,
    rmw_mask,
    issue,
    returned,
    copied,
    decide_valid,
    decide_entry,
    decide_forward,
    decide_src,
    axi_free_valid,
    axi_free_entry,
    fill_valid,
    fill_rentry,
    valid,
    rmw,
    bank,
    row,
    chunk,
    mask,
    pend,
    forward,
    src,
    done,
    free
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = RSD_CHUNK_COLS;

  input wire clk;
  input wire rst_n;

  // AXI READ ALLOCATION
  input wire rd_take;
  input wire [ENTRY_W-1:0] rd_entry;
  input wire [RSD_BANK_W-1:0] axi_rd_bank;
  input wire [ROW_W-1:0] axi_rd_row;
  input wire [RSD_CHUNK_W-1:0] axi_rd_chunk;
  input wire [COLS-1:0] axi_rd_mask;

  // RMW READ ALLOCATION
  input wire rmw_take;
  input wire [ENTRY_W-1:0] rmw_rentry;
  input wire [RSD_BANK_W-1:0] rmw_bank;
  input wire [ROW_W-1:0] rmw_row;
  input wire [RSD_CHUNK_W-1:0] rmw_chunk;
  input wire [COLS-1:0] rmw_mask;

  // COLUMN EVENTS
  input wire [QUEUE_DEPTH*COLS-1:0] issue;  // RD on the port
  input wire [QUEUE_DEPTH*COLS-1:0] returned;  // DRAM data written to the buffer
  input wire [QUEUE_DEPTH*COLS-1:0] copied;  // forwarding copy written to the buffer

  // HAZARD DECISIONS
  input wire [LANES-1:0] decide_valid;
  input wire [LANES*ENTRY_W-1:0] decide_entry;
  input wire [LANES*COLS-1:0] decide_forward;
  input wire [LANES*COLS*ENTRY_W-1:0] decide_src;

  // RELEASE
  input wire axi_free_valid;
  input wire [ENTRY_W-1:0] axi_free_entry;
  input wire fill_valid;
  input wire [ENTRY_W-1:0] fill_rentry;

  // ENTRY STATE
  output wire [QUEUE_DEPTH-1:0] valid;
  output wire [QUEUE_DEPTH-1:0] rmw;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] chunk;
  output wire [QUEUE_DEPTH*COLS-1:0] mask;
  output wire [QUEUE_DEPTH*COLS-1:0] pend;  // not yet read or copied
  output wire [QUEUE_DEPTH*COLS-1:0] forward;  // waits for a forwarding copy
  output wire [QUEUE_DEPTH*COLS*ENTRY_W-1:0] src;
  output wire [QUEUE_DEPTH*COLS-1:0] done;
  output wire [QUEUE_DEPTH-1:0] free;

  reg [QUEUE_DEPTH-1:0] valid_q;
  reg [QUEUE_DEPTH-1:0] rmw_q;
  reg [QUEUE_DEPTH*RSD_BANK_W-1:0] bank_q;
  reg [QUEUE_DEPTH*ROW_W-1:0] row_q;
  reg [QUEUE_DEPTH*RSD_CHUNK_W-1:0] chunk_q;
  reg [QUEUE_DEPTH*COLS-1:0] mask_q;
  reg [QUEUE_DEPTH*COLS-1:0] pend_q;
  reg [QUEUE_DEPTH*COLS-1:0] forward_q;
  reg [QUEUE_DEPTH*COLS*ENTRY_W-1:0] src_q;
  reg [QUEUE_DEPTH*COLS-1:0] done_q;
  reg [QUEUE_DEPTH-1:0] free_vector;

  integer entry;
  integer lane;
  integer column;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      free_vector[entry] = valid_q[entry] &&
          ((axi_free_valid && (axi_free_entry == entry[ENTRY_W-1:0])) ||
           (fill_valid && (fill_rentry == entry[ENTRY_W-1:0])));
    end
  end

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {QUEUE_DEPTH{1'b0}};
      rmw_q <= {QUEUE_DEPTH{1'b0}};
      bank_q <= {QUEUE_DEPTH * RSD_BANK_W{1'b0}};
      row_q <= {QUEUE_DEPTH * ROW_W{1'b0}};
      chunk_q <= {QUEUE_DEPTH * RSD_CHUNK_W{1'b0}};
      mask_q <= {QUEUE_DEPTH * COLS{1'b0}};
      pend_q <= {QUEUE_DEPTH * COLS{1'b0}};
      forward_q <= {QUEUE_DEPTH * COLS{1'b0}};
      src_q <= {QUEUE_DEPTH * COLS * ENTRY_W{1'b0}};
      done_q <= {QUEUE_DEPTH * COLS{1'b0}};
    end else begin
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (rd_take && (rd_entry == entry[ENTRY_W-1:0])) begin
          valid_q[entry] <= 1'b1;
          rmw_q[entry] <= 1'b0;
          bank_q[entry*RSD_BANK_W+:RSD_BANK_W] <= axi_rd_bank;
          row_q[entry*ROW_W+:ROW_W] <= axi_rd_row;
          chunk_q[entry*RSD_CHUNK_W+:RSD_CHUNK_W] <= axi_rd_chunk;
          mask_q[entry*COLS+:COLS] <= axi_rd_mask;
          pend_q[entry*COLS+:COLS] <= axi_rd_mask;
          forward_q[entry*COLS+:COLS] <= {COLS{1'b0}};
          done_q[entry*COLS+:COLS] <= {COLS{1'b0}};
        end else if (rmw_take && (rmw_rentry == entry[ENTRY_W-1:0])) begin
          valid_q[entry] <= 1'b1;
          rmw_q[entry] <= 1'b1;
          bank_q[entry*RSD_BANK_W+:RSD_BANK_W] <= rmw_bank;
          row_q[entry*ROW_W+:ROW_W] <= rmw_row;
          chunk_q[entry*RSD_CHUNK_W+:RSD_CHUNK_W] <= rmw_chunk;
          mask_q[entry*COLS+:COLS] <= rmw_mask;
          pend_q[entry*COLS+:COLS] <= rmw_mask;
          forward_q[entry*COLS+:COLS] <= {COLS{1'b0}};
          done_q[entry*COLS+:COLS] <= {COLS{1'b0}};
        end else begin
          if (free_vector[entry]) begin
            valid_q[entry] <= 1'b0;
            rmw_q[entry]   <= 1'b0;
          end
          pend_q[entry*COLS+:COLS] <= pend_q[entry*COLS+:COLS] & ~issue[entry*COLS+:COLS] &
              ~copied[entry*COLS+:COLS];
          done_q[entry*COLS+:COLS] <= done_q[entry*COLS+:COLS] | returned[entry*COLS+:COLS] |
              copied[entry*COLS+:COLS];
          forward_q[entry*COLS+:COLS] <= forward_q[entry*COLS+:COLS] & ~copied[entry*COLS+:COLS];
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (decide_valid[lane] && (decide_entry[lane*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
              forward_q[entry*COLS+:COLS] <= decide_forward[lane*COLS+:COLS];
              for (column = 0; column < COLS; column = column + 1) begin
                src_q[(entry*COLS+column)*ENTRY_W+:ENTRY_W] <=
                    decide_src[(lane*COLS+column)*ENTRY_W+:ENTRY_W];
              end
            end
          end
        end
      end
    end
  end

  assign valid = valid_q;
  assign rmw = rmw_q;
  assign bank = bank_q;
  assign row = row_q;
  assign chunk = chunk_q;
  assign mask = mask_q;
  assign pend = pend_q;
  assign forward = forward_q;
  assign src = src_q;
  assign done = done_q;
  assign free = free_vector;

endmodule
