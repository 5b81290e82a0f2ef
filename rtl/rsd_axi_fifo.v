// Show-ahead request FIFO on a 1R1W RAM with a small prefetch buffer.
module rsd_axi_fifo #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 53
) (
    clk,
    rst_n,
    push_valid,
    push_data,
    pop_valid,
    pop_ready,
    pop_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer PREFETCH = 4;  // covers the RAM latency at one pop per clock
  localparam integer PREFETCH_W = 2;
  localparam integer PREFETCH_COUNT_W = PREFETCH_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [WIDTH-1:0] push_data;
  output wire pop_valid;
  input wire pop_ready;
  output wire [WIDTH-1:0] pop_data;

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] ram_count_q;
  reg read_pending_q;
  reg [PREFETCH_W-1:0] pf_head_q;
  reg [PREFETCH_W-1:0] pf_tail_q;
  reg [PREFETCH_COUNT_W-1:0] pf_count_q;
  reg [WIDTH-1:0] pf_data_q[0:PREFETCH-1];

  wire [WIDTH-1:0] ram_rd_data;
  wire read_issue;
  wire pop;
  wire [PREFETCH_COUNT_W:0] pf_room_used;

  // RAM ISSUE
  // The issue test ignores this clock's pop to keep the pop path out of the RAM read enable.
  assign pf_room_used = {1'b0, pf_count_q} + {{PREFETCH_COUNT_W{1'b0}}, read_pending_q};
  assign read_issue = (ram_count_q != {COUNT_W{1'b0}}) && (pf_room_used < PREFETCH[PREFETCH_COUNT_W:0]);
  assign pop = pop_valid && pop_ready;

  rsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .wr_en(push_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en(read_issue),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      ram_count_q <= {COUNT_W{1'b0}};
      read_pending_q <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + {{(COUNT_W - 1) {1'b0}}, push_valid}
          - {{(COUNT_W - 1) {1'b0}}, read_issue};
      read_pending_q <= read_issue;
    end
  end

  // PREFETCH BUFFER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_head_q  <= {PREFETCH_W{1'b0}};
      pf_tail_q  <= {PREFETCH_W{1'b0}};
      pf_count_q <= {PREFETCH_COUNT_W{1'b0}};
    end else begin
      if (read_pending_q) begin
        pf_tail_q <= pf_tail_q + 1'b1;
      end
      if (pop) begin
        pf_head_q <= pf_head_q + 1'b1;
      end
      pf_count_q <= pf_count_q + {{(PREFETCH_COUNT_W - 1) {1'b0}}, read_pending_q}
          - {{(PREFETCH_COUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (read_pending_q) begin
      pf_data_q[pf_tail_q] <= ram_rd_data;
    end
  end

  assign pop_valid = (pf_count_q != {PREFETCH_COUNT_W{1'b0}});
  assign pop_data  = pf_data_q[pf_head_q];

endmodule
