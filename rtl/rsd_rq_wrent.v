// Write entry state, merge target search and write entry release.
module rsd_rq_wrent #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer ROW_W = 15,
    parameter integer LANES = 2
) (
    clk,
    rst_n,
    axi_wr_valid,
    axi_wr_bank,
    axi_wr_row,
    axi_wr_chunk,
    axi_wr_mask,
    axi_wr_whole,
    axi_wr_partial,
    wr_ready,
    wr_take,
    wr_entry,
    merge,
    merge_entry,
    tail_clear,
    close,
    issue,
    rmw_take,
    rmw_wentry,
    fill_valid,
    fill_entry,
    fill_mask,
    owed_inc_valid,
    owed_inc_src,
    owed_dec_valid,
    owed_dec_src,
    settled,
    valid,
    bank,
    row,
    chunk,
    pend,
    whole,
    part,
    owe,
    free
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = RSD_CHUNK_COLS;
  localparam integer OWED_W = ENTRY_W + 3;  // up to every column of every read entry

  input wire clk;
  input wire rst_n;

  // WRITE CHUNK
  input wire axi_wr_valid;
  input wire [RSD_BANK_W-1:0] axi_wr_bank;
  input wire [ROW_W-1:0] axi_wr_row;
  input wire [RSD_CHUNK_W-1:0] axi_wr_chunk;
  input wire [COLS-1:0] axi_wr_mask;
  input wire [COLS-1:0] axi_wr_whole;  // columns with all strobes set
  input wire axi_wr_partial;  // a column of the chunk misses strobes
  input wire wr_ready;
  input wire wr_take;
  input wire [ENTRY_W-1:0] wr_entry;
  output wire merge;
  output wire [ENTRY_W-1:0] merge_entry;

  // ORDERING EVENTS
  input wire [QUEUE_DEPTH-1:0] tail_clear;  // a younger write of the chunk took an entry
  input wire [QUEUE_DEPTH-1:0] close;  // a read of the chunk was accepted
  input wire [QUEUE_DEPTH*COLS-1:0] issue;  // WR on the port
  input wire rmw_take;
  input wire [ENTRY_W-1:0] rmw_wentry;
  input wire fill_valid;
  input wire [ENTRY_W-1:0] fill_entry;
  input wire [COLS-1:0] fill_mask;

  // FORWARDING COPIES OWED
  input wire [LANES*COLS-1:0] owed_inc_valid;
  input wire [LANES*COLS*ENTRY_W-1:0] owed_inc_src;
  input wire [COLS-1:0] owed_dec_valid;
  input wire [COLS*ENTRY_W-1:0] owed_dec_src;

  input wire [QUEUE_DEPTH-1:0] settled;

  // ENTRY STATE
  output wire [QUEUE_DEPTH-1:0] valid;
  output wire [QUEUE_DEPTH*RSD_BANK_W-1:0] bank;
  output wire [QUEUE_DEPTH*ROW_W-1:0] row;
  output wire [QUEUE_DEPTH*RSD_CHUNK_W-1:0] chunk;
  output wire [QUEUE_DEPTH*COLS-1:0] pend;
  output wire [QUEUE_DEPTH*COLS-1:0] whole;
  output wire [QUEUE_DEPTH-1:0] part;
  output wire [QUEUE_DEPTH-1:0] owe;  // unfilled partial column and no RMW read yet, settled or not
  output wire [QUEUE_DEPTH-1:0] free;

  reg [QUEUE_DEPTH-1:0] valid_q;
  reg [QUEUE_DEPTH*RSD_BANK_W-1:0] bank_q;
  reg [QUEUE_DEPTH*ROW_W-1:0] row_q;
  reg [QUEUE_DEPTH*RSD_CHUNK_W-1:0] chunk_q;
  reg [QUEUE_DEPTH*COLS-1:0] pend_q;
  reg [QUEUE_DEPTH*COLS-1:0] whole_q;
  reg [QUEUE_DEPTH-1:0] rmw_open_q;
  reg [QUEUE_DEPTH-1:0] closed_q;
  reg [QUEUE_DEPTH-1:0] tail_q;
  reg [QUEUE_DEPTH-1:0] issued_q;
  reg [QUEUE_DEPTH*OWED_W-1:0] owed_q;

  // MERGE TARGET
  // Only the youngest write of a chunk is a candidate. A tail or close event of
  // this clock already rules an entry out. An entry with an unfilled partial
  // column takes no merge. RMW reads are taken only for such entries, so the
  // merge never waits for the RMW handshake of the same clock. A chunk with a
  // partial column takes an entry of its own, because an entry made partial by a
  // merge would wait for an RMW read ranked behind reads accepted after the entry.
  reg [QUEUE_DEPTH-1:0] merge_vector;
  reg [ENTRY_W-1:0] merge_index;
  reg [QUEUE_DEPTH-1:0] partial;
  integer entry;

  always @(*) begin
    merge_vector = {QUEUE_DEPTH{1'b0}};
    merge_index  = {ENTRY_W{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      partial[entry] = |(pend_q[entry*COLS+:COLS] & ~whole_q[entry*COLS+:COLS]);
      merge_vector[entry] = valid_q[entry] && tail_q[entry] && !closed_q[entry] && !rmw_open_q[entry] &&
          !issued_q[entry] && !partial[entry] && !axi_wr_partial && !tail_clear[entry] && !close[entry] &&
          !(|issue[entry*COLS+:COLS]) &&
          (bank_q[entry*RSD_BANK_W+:RSD_BANK_W] == axi_wr_bank) && (row_q[entry*ROW_W+:ROW_W] == axi_wr_row) &&
          (chunk_q[entry*RSD_CHUNK_W+:RSD_CHUNK_W] == axi_wr_chunk);
      if (merge_vector[entry]) begin
        merge_index = merge_index | entry[ENTRY_W-1:0];
      end
    end
  end

  assign merge = axi_wr_valid && wr_ready && (|merge_vector);
  assign merge_entry = merge_index;

  // OWED COUNT CHANGES
  reg [QUEUE_DEPTH*OWED_W-1:0] owed_d;
  reg [OWED_W-1:0] owed_up;
  reg [OWED_W-1:0] owed_down;
  integer event_index;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      owed_up   = {OWED_W{1'b0}};
      owed_down = {OWED_W{1'b0}};
      for (event_index = 0; event_index < LANES * COLS; event_index = event_index + 1) begin
        if (owed_inc_valid[event_index] &&
            (owed_inc_src[event_index*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
          owed_up = owed_up + 1'b1;
        end
      end
      for (event_index = 0; event_index < COLS; event_index = event_index + 1) begin
        if (owed_dec_valid[event_index] && (owed_dec_src[event_index*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
          owed_down = owed_down + 1'b1;
        end
      end
      owed_d[entry*OWED_W+:OWED_W] = owed_q[entry*OWED_W+:OWED_W] + owed_up - owed_down;
    end
  end

  // RELEASE
  // An entry goes once every column is on the port and no copy is owed. The
  // buffer read of a WR of the last clock happens in this clock, before reuse.
  reg [QUEUE_DEPTH-1:0] free_vector;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      free_vector[entry] = valid_q[entry] && !(|pend_q[entry*COLS+:COLS]) &&
          (owed_q[entry*OWED_W+:OWED_W] == {OWED_W{1'b0}}) && settled[entry];
    end
  end

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {QUEUE_DEPTH{1'b0}};
      bank_q <= {QUEUE_DEPTH * RSD_BANK_W{1'b0}};
      row_q <= {QUEUE_DEPTH * ROW_W{1'b0}};
      chunk_q <= {QUEUE_DEPTH * RSD_CHUNK_W{1'b0}};
      pend_q <= {QUEUE_DEPTH * COLS{1'b0}};
      whole_q <= {QUEUE_DEPTH * COLS{1'b0}};
      rmw_open_q <= {QUEUE_DEPTH{1'b0}};
      closed_q <= {QUEUE_DEPTH{1'b0}};
      tail_q <= {QUEUE_DEPTH{1'b0}};
      issued_q <= {QUEUE_DEPTH{1'b0}};
      owed_q <= {QUEUE_DEPTH * OWED_W{1'b0}};
    end else begin
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        owed_q[entry*OWED_W+:OWED_W] <= owed_d[entry*OWED_W+:OWED_W];

        if (wr_take && (wr_entry == entry[ENTRY_W-1:0])) begin
          valid_q[entry] <= 1'b1;
          bank_q[entry*RSD_BANK_W+:RSD_BANK_W] <= axi_wr_bank;
          row_q[entry*ROW_W+:ROW_W] <= axi_wr_row;
          chunk_q[entry*RSD_CHUNK_W+:RSD_CHUNK_W] <= axi_wr_chunk;
          pend_q[entry*COLS+:COLS] <= axi_wr_mask;
          whole_q[entry*COLS+:COLS] <= axi_wr_whole & axi_wr_mask;
          rmw_open_q[entry] <= 1'b0;
          closed_q[entry] <= 1'b0;
          tail_q[entry] <= 1'b1;
          issued_q[entry] <= 1'b0;
        end else begin
          if (free_vector[entry]) begin
            valid_q[entry] <= 1'b0;
          end

          // Merges and WRs never meet on one entry in a clock.
          if (merge && (merge_index == entry[ENTRY_W-1:0])) begin
            pend_q[entry*COLS+:COLS]  <= pend_q[entry*COLS+:COLS] | axi_wr_mask;
            whole_q[entry*COLS+:COLS] <= whole_q[entry*COLS+:COLS] | (axi_wr_whole & axi_wr_mask);
          end else begin
            pend_q[entry*COLS+:COLS] <= pend_q[entry*COLS+:COLS] & ~issue[entry*COLS+:COLS];
            if (fill_valid && (fill_entry == entry[ENTRY_W-1:0])) begin
              whole_q[entry*COLS+:COLS] <= whole_q[entry*COLS+:COLS] | fill_mask;
            end
          end

          if (|issue[entry*COLS+:COLS]) begin
            issued_q[entry] <= 1'b1;
          end
          if (tail_clear[entry]) begin
            tail_q[entry] <= 1'b0;
          end
          if (close[entry]) begin
            closed_q[entry] <= 1'b1;
          end
          if (rmw_take && (rmw_wentry == entry[ENTRY_W-1:0])) begin
            rmw_open_q[entry] <= 1'b1;
          end else if (fill_valid && (fill_entry == entry[ENTRY_W-1:0])) begin
            rmw_open_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // OUTPUTS
  genvar index;
  generate
    for (index = 0; index < QUEUE_DEPTH; index = index + 1) begin : g_part
      assign part[index] = valid_q[index] && settled[index] && !rmw_open_q[index] &&
          (|(pend_q[index*COLS+:COLS] & ~whole_q[index*COLS+:COLS]));
      assign owe[index] = valid_q[index] && !rmw_open_q[index] && partial[index];
    end
  endgenerate

  assign valid = valid_q;
  assign bank  = bank_q;
  assign row   = row_q;
  assign chunk = chunk_q;
  assign pend  = pend_q;
  assign whole = whole_q;
  assign free  = free_vector;

endmodule
