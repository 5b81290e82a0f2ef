// Forwarding copy engines, one per column position, from the write buffer to the read buffer.
module rsd_rq_fwd #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    forward,
    older,
    src,
    wbuf_busy,
    rbuf_busy,
    wbuf_data,
    wbuf_rd_en,
    wbuf_rd_addr,
    rbuf_wr_en,
    rbuf_wr_addr,
    rbuf_wr_data,
    copy_done,
    copy_entry,
    copy_src,
    hold_pos
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam integer COLS = RSD_CHUNK_COLS;
  localparam integer DATA_W = RSD_COL_DATA_W;
  localparam integer WAIT_W = 3;
  // Clocks a copy may lose its port before the scheduler keeps the position free.
  localparam [WAIT_W-1:0] WAIT_LIMIT = 3'd4;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_READ = 2'd1;
  localparam [STATE_W-1:0] STATE_CAPTURE = 2'd2;
  localparam [STATE_W-1:0] STATE_WRITE = 2'd3;

  input wire clk;
  input wire rst_n;

  // COPIES OWED
  input wire [QUEUE_DEPTH*COLS-1:0] forward;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] older;  // [i*QUEUE_DEPTH+j]: read j older than read i
  input wire [QUEUE_DEPTH*COLS*ENTRY_W-1:0] src;

  // BUFFER PORTS
  input wire [COLS-1:0] wbuf_busy;  // write buffer read port taken by WR data
  input wire [COLS-1:0] rbuf_busy;  // read buffer write port taken by DRAM data
  input wire [COLS*DATA_W-1:0] wbuf_data;
  output wire [COLS-1:0] wbuf_rd_en;
  output wire [COLS*ENTRY_W-1:0] wbuf_rd_addr;
  output wire [COLS-1:0] rbuf_wr_en;
  output wire [COLS*ENTRY_W-1:0] rbuf_wr_addr;
  output wire [COLS*DATA_W-1:0] rbuf_wr_data;

  // COMPLETION
  output wire [COLS-1:0] copy_done;
  output wire [COLS*ENTRY_W-1:0] copy_entry;
  output wire [COLS*ENTRY_W-1:0] copy_src;
  output wire [COLS-1:0] hold_pos;

  genvar position;
  generate
    for (position = 0; position < COLS; position = position + 1) begin : g_engine
      reg [STATE_W-1:0] state_q;
      reg [ENTRY_W-1:0] entry_q;
      reg [ENTRY_W-1:0] src_q;
      reg [DATA_W-1:0] data_q;
      reg [WAIT_W-1:0] wait_q;
      reg hold_q;
      reg pick_valid;
      reg [ENTRY_W-1:0] pick_entry;
      reg [ENTRY_W-1:0] pick_src;
      wire stalled;
      integer entry;

      // OLDEST READ FIRST
      // The longest-waiting copy must win, or the clock that a hold frees can go to a younger copy.
      reg [QUEUE_DEPTH-1:0] owed;
      reg [QUEUE_DEPTH-1:0] oldest;

      always @(*) begin
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          owed[entry] = forward[entry*COLS+position];
        end
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          oldest[entry] = owed[entry] && !(|(owed & older[entry*QUEUE_DEPTH+:QUEUE_DEPTH]));
        end
        pick_valid = |owed;
        pick_entry = {ENTRY_W{1'b0}};
        pick_src   = {ENTRY_W{1'b0}};
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          if (oldest[entry]) begin
            pick_entry = pick_entry | entry[ENTRY_W-1:0];
            pick_src   = pick_src | src[(entry*COLS+position)*ENTRY_W+:ENTRY_W];
          end
        end
      end

      assign stalled = ((state_q == STATE_READ) && wbuf_busy[position]) ||
          ((state_q == STATE_WRITE) && rbuf_busy[position]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= STATE_IDLE;
          entry_q <= {ENTRY_W{1'b0}};
          src_q   <= {ENTRY_W{1'b0}};
          wait_q  <= {WAIT_W{1'b0}};
          hold_q  <= 1'b0;
        end else begin
          case (state_q)
            STATE_IDLE: begin
              if (pick_valid) begin
                state_q <= STATE_READ;
                entry_q <= pick_entry;
                src_q   <= pick_src;
              end
            end
            STATE_READ: begin
              if (!wbuf_busy[position]) begin
                state_q <= STATE_CAPTURE;
              end
            end
            STATE_CAPTURE: begin
              state_q <= STATE_WRITE;
            end
            default: begin
              if (!rbuf_busy[position]) begin
                state_q <= STATE_IDLE;
              end
            end
          endcase

          // STARVATION RELIEF
          hold_q <= 1'b0;
          if (!stalled) begin
            wait_q <= {WAIT_W{1'b0}};
          end else if (wait_q == WAIT_LIMIT - 1'b1) begin
            wait_q <= {WAIT_W{1'b0}};
            hold_q <= 1'b1;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end
      end

      // HOLDING REGISTER
      always @(posedge clk) begin
        if (state_q == STATE_CAPTURE) begin
          data_q <= wbuf_data[position*DATA_W+:DATA_W];
        end
      end

      assign wbuf_rd_en[position] = (state_q == STATE_READ) && !wbuf_busy[position];
      assign wbuf_rd_addr[position*ENTRY_W+:ENTRY_W] = src_q;
      assign rbuf_wr_en[position] = (state_q == STATE_WRITE) && !rbuf_busy[position];
      assign rbuf_wr_addr[position*ENTRY_W+:ENTRY_W] = entry_q;
      assign rbuf_wr_data[position*DATA_W+:DATA_W] = data_q;
      assign copy_done[position] = rbuf_wr_en[position];
      assign copy_entry[position*ENTRY_W+:ENTRY_W] = entry_q;
      assign copy_src[position*ENTRY_W+:ENTRY_W] = src_q;
      assign hold_pos[position] = hold_q;
    end
  endgenerate

endmodule
