// Slot countdown until a class of command is legal again.
module rsd_bank_timer #(
    parameter integer TIMER_W = 9,
    parameter integer READY_SLOTS = 2
) (
    clk,
    rst_n,
    load_valid,
    load_slots,
    load_hold,
    count_next,
    ready_aged,
    ready
);

  input wire clk;
  input wire rst_n;

  // NEW CONSTRAINT FROM THIS CLOCK
  input wire load_valid;
  input wire [TIMER_W-1:0] load_slots;  // from slot 0 of the next clock
  input wire [READY_SLOTS-1:0] load_hold;  // [k] = load_valid & (load_slots > k)

  output wire [TIMER_W-1:0] count_next;
  output wire [READY_SLOTS-1:0] ready_aged;  // [k] = ready if nothing loads in this clock
  output wire [READY_SLOTS-1:0] ready;  // [k] = count_next <= k

  localparam [TIMER_W-1:0] SLOTS_PER_CLOCK = 2;

  reg  [TIMER_W-1:0] count_q;
  wire [TIMER_W-1:0] count_aged;
  wire [TIMER_W-1:0] count_load;

  // AGE, THEN TAKE THE LATER LIMIT
  assign count_aged = (count_q > SLOTS_PER_CLOCK) ? count_q - SLOTS_PER_CLOCK : {TIMER_W{1'b0}};
  assign count_load = load_valid ? load_slots : {TIMER_W{1'b0}};
  assign count_next = (count_load > count_aged) ? count_load : count_aged;

  // The flags use the aged register and the hold bits, which the caller
  // forms from registered limits, so no compare sits behind the decode.
  genvar k;
  generate
    for (k = 0; k < READY_SLOTS; k = k + 1) begin : g_ready
      assign ready_aged[k] = count_q <= SLOTS_PER_CLOCK + k;
      assign ready[k] = ready_aged[k] & ~load_hold[k];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {TIMER_W{1'b0}};
    end else begin
      count_q <= count_next;
    end
  end

endmodule
