// One-hot selection of a field from a packed array of entries.
module rsd_sched_select #(
    parameter integer NUM_ENTRIES = 32,
    parameter integer WIDTH = 8
) (
    select,
    data,
    result
);

  input wire [NUM_ENTRIES-1:0] select;
  input wire [NUM_ENTRIES*WIDTH-1:0] data;
  output wire [WIDTH-1:0] result;

  // AND-OR PER BIT
  genvar bit_index;
  genvar entry;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      wire [NUM_ENTRIES-1:0] plane;
      for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin : g_entry
        assign plane[entry] = data[entry*WIDTH+bit_index];
      end
      assign result[bit_index] = |(select & plane);
    end
  endgenerate

endmodule
