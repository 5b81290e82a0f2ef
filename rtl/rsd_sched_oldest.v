// Oldest and second-oldest ready entries under a priority matrix.
module rsd_sched_oldest #(
    parameter integer NUM_ENTRIES = 32
) (
    ready,
    ahead,
    first,
    second
);

  input wire [NUM_ENTRIES-1:0] ready;
  input wire [NUM_ENTRIES*NUM_ENTRIES-1:0] ahead;  // [i*NUM_ENTRIES+j]: j goes before i
  output wire [NUM_ENTRIES-1:0] first;
  output wire [NUM_ENTRIES-1:0] second;

  // PER-ENTRY REDUCTION
  genvar i;
  generate
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin : g_entry
      wire [NUM_ENTRIES-1:0] ready_ahead;
      wire ahead_any;
      wire ahead_many;

      assign ready_ahead = ready & ahead[i*NUM_ENTRIES+:NUM_ENTRIES];

      rsd_sched_many #(
          .WIDTH(NUM_ENTRIES)
      ) u_many (
          .bits(ready_ahead),
          .any (ahead_any),
          .many(ahead_many)
      );

      assign first[i]  = ready[i] & ~ahead_any;
      assign second[i] = ready[i] & ahead_any & ~ahead_many;
    end
  endgenerate

endmodule
