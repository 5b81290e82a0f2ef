// Counts the set bits of a vector with an adder tree.
module rsd_sched_count #(
    parameter integer WIDTH   = 32,
    parameter integer COUNT_W = 6
) (
    bits,
    count
);

  localparam integer NODES = 2 * WIDTH - 1;

  input wire [WIDTH-1:0] bits;
  output wire [COUNT_W-1:0] count;

  // ADDER TREE
  genvar n;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_node
      wire [COUNT_W-1:0] node_sum;
      if (n >= WIDTH - 1) begin : g_leaf
        assign node_sum = {{(COUNT_W - 1) {1'b0}}, bits[n-(WIDTH-1)]};
      end else begin : g_pair
        assign node_sum = g_node[2*n+1].node_sum + g_node[2*n+2].node_sum;
      end
    end
  endgenerate

  assign count = g_node[0].node_sum;

endmodule
