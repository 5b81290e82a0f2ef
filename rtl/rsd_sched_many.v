// Tells whether a vector has any bit and more than one bit set.
module rsd_sched_many #(
    parameter integer WIDTH = 32
) (
    bits,
    any,
    many
);

  localparam integer NODES = 2 * WIDTH - 1;

  input wire [WIDTH-1:0] bits;
  output wire any;
  output wire many;

  // REDUCTION TREE
  // Leaves sit at nodes WIDTH-1 to NODES-1, and node n joins nodes 2n+1 and 2n+2.
  genvar n;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_node
      wire node_any;
      wire node_many;
      if (n >= WIDTH - 1) begin : g_leaf
        assign node_any  = bits[n-(WIDTH-1)];
        assign node_many = 1'b0;
      end else begin : g_pair
        assign node_any = g_node[2*n+1].node_any | g_node[2*n+2].node_any;
        assign node_many = g_node[2*n+1].node_many | g_node[2*n+2].node_many |
            (g_node[2*n+1].node_any & g_node[2*n+2].node_any);
      end
    end
  endgenerate

  assign any  = g_node[0].node_any;
  assign many = g_node[0].node_many;

endmodule
