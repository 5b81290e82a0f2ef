// Fields of the first ready entry in round-robin order, by a select tree.

// The tree is kept apart in synthesis. Mapped together with the list updates of rsd_axi_rob, its
// outputs looked short against those deeper paths, and ABC traded their depth for area.
(* keep_hierarchy *)
module rsd_axi_rob_select #(
    parameter integer NUM_ENTRIES = 68,
    parameter integer FIELD_W = 8
) (
    head,
    complete,
    rr_mask,
    field,
    first_valid,
    first_field
);

  localparam integer NUM_LEVELS = $clog2(NUM_ENTRIES);

  input wire [NUM_ENTRIES-1:0] head;
  input wire [NUM_ENTRIES-1:0] complete;
  input wire [NUM_ENTRIES-1:0] rr_mask;  // entries after the last pick
  input wire [NUM_ENTRIES*FIELD_W-1:0] field;
  output wire first_valid;
  output wire [FIELD_W-1:0] first_field;

  function automatic integer tree_nodes;
    input integer tree_level;
    begin
      tree_nodes = (NUM_ENTRIES + (1 << tree_level) - 1) >> tree_level;
    end
  endfunction

  // A node keeps its lower half unless the upper half alone has a ready entry after the last pick,
  // or alone has a ready entry. With no entry ready the tree yields entry 0.
  function automatic take_upper;
    input lower_valid;
    input lower_after;
    input upper_valid;
    input upper_after;
    begin
      take_upper = (upper_after && !lower_after) || (upper_valid && !lower_valid);
    end
  endfunction

  // TREE
  genvar level;
  genvar node;
  generate
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin : g_level
      localparam integer NUM_NODES = tree_nodes(level);
      wire [NUM_NODES-1:0] valid;
      wire [NUM_NODES-1:0] after;
      wire [NUM_NODES*FIELD_W-1:0] value;
      for (node = 0; node < NUM_NODES; node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign valid[node] = head[node] && complete[node];
          assign after[node] = head[node] && complete[node] && rr_mask[node];
          assign value[node*FIELD_W+:FIELD_W] = field[node*FIELD_W+:FIELD_W];
        end else begin : g_inner
          localparam integer LOWER = 2 * node;
          localparam integer UPPER = 2 * node + 1;
          if (UPPER < tree_nodes(level - 1)) begin : g_merge
            wire lower_valid;
            wire lower_after;
            wire upper_valid;
            wire upper_after;

            assign lower_valid = g_level[level-1].valid[LOWER];
            assign lower_after = g_level[level-1].after[LOWER];
            assign upper_valid = g_level[level-1].valid[UPPER];
            assign upper_after = g_level[level-1].after[UPPER];
            assign valid[node] = lower_valid || upper_valid;
            assign after[node] = lower_after || upper_after;
            assign value[node*FIELD_W+:FIELD_W] = take_upper(
                lower_valid, lower_after, upper_valid, upper_after
            ) ? g_level[level-1].value[UPPER*FIELD_W+:FIELD_W] :
                g_level[level-1].value[LOWER*FIELD_W+:FIELD_W];
          end else begin : g_pass
            assign valid[node] = g_level[level-1].valid[LOWER];
            assign after[node] = g_level[level-1].after[LOWER];
            assign value[node*FIELD_W+:FIELD_W] = g_level[level-1].value[LOWER*FIELD_W+:FIELD_W];
          end
        end
      end
    end
  endgenerate

  // ROOT
  wire lower_valid;
  wire lower_after;
  wire upper_valid;
  wire upper_after;

  assign lower_valid = g_level[NUM_LEVELS-1].valid[0];
  assign lower_after = g_level[NUM_LEVELS-1].after[0];
  assign upper_valid = g_level[NUM_LEVELS-1].valid[1];
  assign upper_after = g_level[NUM_LEVELS-1].after[1];

  assign first_valid = lower_valid || upper_valid;
  assign first_field = take_upper(
      lower_valid, lower_after, upper_valid, upper_after
  ) ? g_level[NUM_LEVELS-1].value[FIELD_W+:FIELD_W] : g_level[NUM_LEVELS-1].value[0+:FIELD_W];

endmodule
