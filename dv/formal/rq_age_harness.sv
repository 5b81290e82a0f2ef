// Free allocation and release around rsd_rq_age for the urgency proof.
module rq_age_harness #(
    parameter integer QUEUE_DEPTH = 4,
    parameter integer LANES = 2,
    parameter integer AGE_W = 14  // RSD_AGE_W
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] alloc_valid,
    input logic [LANES*$clog2(QUEUE_DEPTH)-1:0] alloc_entry,
    input logic [LANES*AGE_W-1:0] alloc_age,
    input logic [QUEUE_DEPTH-1:0] free,
    input logic [QUEUE_DEPTH-1:0] active,
    input logic hold,
    input logic [AGE_W-1:0] cfg_urgent_age,
    input logic [AGE_W-1:0] cfg_age_cap
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  if (AGE_W != RSD_AGE_W) begin : g_age_width
    $error("AGE_W must equal RSD_AGE_W");
  end

  // LIMITS
  // Both limits are free and stay constant after reset.
  logic [AGE_W-1:0] urgent_age_q;
  logic [AGE_W-1:0] age_cap_q;

  always @(posedge clk) begin
    urgent_age_q <= cfg_urgent_age;
    age_cap_q <= cfg_age_cap;
  end

  always @(*) begin
    if (rst_n) assume (cfg_urgent_age == urgent_age_q && cfg_age_cap == age_cap_q);
  end

  // RESET
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  // QUEUE ENTRIES
  // An entry is taken only when free, two lanes never take one entry, and only a valid entry that
  // is not taken in the same clock is released. Start ages, activity and hold are free.
  logic [QUEUE_DEPTH-1:0] valid_q;
  logic [QUEUE_DEPTH-1:0] alloc_onehot;
  logic [QUEUE_DEPTH*LANES-1:0] alloc_lane;
  logic [QUEUE_DEPTH*AGE_W-1:0] start_age;

  always @(*) begin
    alloc_onehot = '0;
    alloc_lane   = '0;
    start_age    = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (alloc_valid[lane]) begin
        alloc_onehot[alloc_entry[lane*ENTRY_W+:ENTRY_W]] = 1'b1;
        alloc_lane[alloc_entry[lane*ENTRY_W+:ENTRY_W]*LANES+lane] = 1'b1;
        start_age[alloc_entry[lane*ENTRY_W+:ENTRY_W]*AGE_W+:AGE_W] = alloc_age[lane*AGE_W+:AGE_W];
      end
    end
  end

  always @(*) begin
    assume (rst_n == !first_q);
    for (int lane = 0; lane < LANES; lane++) begin
      if (alloc_valid[lane]) assume (!valid_q[alloc_entry[lane*ENTRY_W+:ENTRY_W]]);
      for (int other = 0; other < lane; other++) begin
        if (alloc_valid[lane] && alloc_valid[other])
          assume (alloc_entry[lane*ENTRY_W+:ENTRY_W] != alloc_entry[other*ENTRY_W+:ENTRY_W]);
      end
    end
    assume ((free & ~valid_q) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= (valid_q & ~free) | alloc_onehot;
  end

  // DESIGN
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] older;
  logic [QUEUE_DEPTH*AGE_W-1:0] age_next;
  logic [QUEUE_DEPTH-1:0] urgent;
  logic age_err;

  rsd_rq_age #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .LANES(LANES)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .alloc_age(alloc_age),
      .free(free),
      .valid(valid_q),
      .active(active),
      .hold(hold),
      .cfg_urgent_age(cfg_urgent_age),
      .cfg_age_cap(cfg_age_cap),
      .older(older),
      .age_next(age_next),
      .urgent(urgent),
      .age_err(age_err)
  );

  // SHADOW
  // wait_q starts at the lane's start age and counts the clocks after the allocation clock in which
  // the hold is low, and stops at the top of its range. before_q of each pair records which entry
  // was taken first, and the lower lane of one clock is the earlier.
  logic [QUEUE_DEPTH*AGE_W-1:0] wait_q;
  logic [QUEUE_DEPTH*AGE_W-1:0] wait_d;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] before_q;  // [i*QUEUE_DEPTH+j]: j taken before i
  logic [QUEUE_DEPTH-1:0] urgent_exp_q;
  logic [QUEUE_DEPTH-1:0] over_q;
  logic err_exp_q;

  always @(*) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      wait_d[e*AGE_W+:AGE_W] = wait_q[e*AGE_W+:AGE_W];
      if (alloc_onehot[e]) wait_d[e*AGE_W+:AGE_W] = start_age[e*AGE_W+:AGE_W];
      else if (valid_q[e] && !hold && wait_q[e*AGE_W+:AGE_W] != '1)
        wait_d[e*AGE_W+:AGE_W] = wait_q[e*AGE_W+:AGE_W] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      before_q <= '0;
      urgent_exp_q <= '0;
      over_q <= '0;
      err_exp_q <= 1'b0;
    end else begin
      wait_q <= wait_d;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        urgent_exp_q[e] <= valid_q[e] && !free[e] && !alloc_onehot[e] &&
            wait_q[e*AGE_W+:AGE_W] >= cfg_urgent_age;
        over_q[e] <= valid_q[e] && active[e] && !alloc_onehot[e] && wait_q[e*AGE_W+:AGE_W] >= cfg_age_cap;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (free[e] || free[j] || e == j) begin
            before_q[e*QUEUE_DEPTH+j] <= 1'b0;
          end else if (alloc_onehot[e]) begin
            before_q[e*QUEUE_DEPTH+j] <= valid_q[j] ||
                (alloc_onehot[j] && lane_of(alloc_lane, j) < lane_of(alloc_lane, e));
          end else if (alloc_onehot[j]) begin
            before_q[e*QUEUE_DEPTH+j] <= 1'b0;
          end
        end
      end
      err_exp_q <= |over_q;
    end
  end

  function automatic integer lane_of(input logic [QUEUE_DEPTH*LANES-1:0] lanes, input integer e);
    lane_of = 0;
    for (int lane = 0; lane < LANES; lane++) if (lanes[e*LANES+lane]) lane_of = lane;
  endfunction

  // PROPERTIES
  // Ages and the ages after the edge follow the wait, urgency and the error bit follow the limits,
  // and the age matrix is a strict order of the valid entries by allocation.
  logic [QUEUE_DEPTH-1:0] bad_wait;
  logic [QUEUE_DEPTH*QUEUE_DEPTH-1:0] bad_order;

  always @(*) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      bad_wait[e] = u_age.age_q[e*AGE_W+:AGE_W] != wait_q[e*AGE_W+:AGE_W];
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        bad_order[e*QUEUE_DEPTH+j] = valid_q[e] && valid_q[j] && e != j &&
            (older[e*QUEUE_DEPTH+j] != before_q[e*QUEUE_DEPTH+j] ||
             older[e*QUEUE_DEPTH+j] == older[j*QUEUE_DEPTH+e]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_wait : assert (bad_wait == '0);
      a_next : assert (age_next == wait_d);
      a_urgent : assert (urgent == urgent_exp_q);
      a_over : assert (u_age.over_cap_q == over_q);
      a_error : assert (age_err == err_exp_q);
      a_order : assert (bad_order == '0);
    end
  end

endmodule
