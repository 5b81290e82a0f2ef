// Age matrix, age counters and urgency of one queue.
module rsd_rq_age #(
    parameter integer QUEUE_DEPTH = 32,
    parameter integer LANES = 1
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_entry,
    alloc_age,
    free,
    valid,
    active,
    hold,
    cfg_urgent_age,
    cfg_age_cap,
    older,
    age_next,
    urgent,
    age_err
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // ALLOCATION AND RELEASE
  // Of two allocations in one clock, the lower lane is the older.
  input wire [LANES-1:0] alloc_valid;
  input wire [LANES*ENTRY_W-1:0] alloc_entry;
  input wire [LANES*RSD_AGE_W-1:0] alloc_age;  // age an entry starts with
  input wire [QUEUE_DEPTH-1:0] free;
  input wire [QUEUE_DEPTH-1:0] valid;
  input wire [QUEUE_DEPTH-1:0] active;  // entry still waits for a column command
  input wire hold;  // ages stand still while set

  // LIMITS
  input wire [RSD_AGE_W-1:0] cfg_urgent_age;
  input wire [RSD_AGE_W-1:0] cfg_age_cap;

  output wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] older;  // [i*QUEUE_DEPTH+j]: j older than i
  output wire [QUEUE_DEPTH*RSD_AGE_W-1:0] age_next;  // ages after this clock edge
  output wire [QUEUE_DEPTH-1:0] urgent;
  output wire age_err;

  // ALLOCATION DECODE
  reg [QUEUE_DEPTH-1:0] alloc_onehot;
  reg [QUEUE_DEPTH*LANES-1:0] alloc_lane;  // [entry*LANES+lane]
  reg [QUEUE_DEPTH*RSD_AGE_W-1:0] start_age;
  integer lane;
  integer entry;

  always @(*) begin
    alloc_onehot = {QUEUE_DEPTH{1'b0}};
    alloc_lane   = {QUEUE_DEPTH * LANES{1'b0}};
    start_age    = {QUEUE_DEPTH * RSD_AGE_W{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (alloc_valid[lane] && (alloc_entry[lane*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0])) begin
          alloc_onehot[entry] = 1'b1;
          alloc_lane[entry*LANES+lane] = 1'b1;
          start_age[entry*RSD_AGE_W+:RSD_AGE_W] = start_age[entry*RSD_AGE_W+:RSD_AGE_W] |
              alloc_age[lane*RSD_AGE_W+:RSD_AGE_W];
        end
      end
    end
  end

  // AGE MATRIX
  reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] older_q;
  reg [QUEUE_DEPTH*QUEUE_DEPTH-1:0] older_d;
  integer row;
  integer column;
  integer older_lane;
  integer other;

  // The lane loops run under a condition, so their variables are set first to keep them out of
  // latch inference.
  always @(*) begin
    older_lane = 0;
    other = 0;
    for (row = 0; row < QUEUE_DEPTH; row = row + 1) begin
      for (column = 0; column < QUEUE_DEPTH; column = column + 1) begin
        older_d[row*QUEUE_DEPTH+column] = older_q[row*QUEUE_DEPTH+column] && !free[column] && !free[row];
        if (alloc_onehot[row]) begin
          older_d[row*QUEUE_DEPTH+column] = valid[column] && !free[column] && (row != column);
          for (older_lane = 0; older_lane < LANES; older_lane = older_lane + 1) begin
            for (other = 0; other < LANES; other = other + 1) begin
              if ((other < older_lane) && alloc_lane[row*LANES+older_lane] &&
                  alloc_lane[column*LANES+other]) begin
                older_d[row*QUEUE_DEPTH+column] = 1'b1;
              end
            end
          end
        end
        if (alloc_onehot[column]) begin
          if (!alloc_onehot[row]) begin
            older_d[row*QUEUE_DEPTH+column] = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= {QUEUE_DEPTH * QUEUE_DEPTH{1'b0}};
    end else begin
      older_q <= older_d;
    end
  end

  assign older = older_q;

  // AGE COUNTERS
  reg [QUEUE_DEPTH*RSD_AGE_W-1:0] age_q;
  reg [QUEUE_DEPTH*RSD_AGE_W-1:0] age_d;
  reg [QUEUE_DEPTH-1:0] urgent_q;
  reg [QUEUE_DEPTH-1:0] over_cap_q;
  reg age_err_q;
  wire [RSD_AGE_W-1:0] age_max = {RSD_AGE_W{1'b1}};

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      age_d[entry*RSD_AGE_W+:RSD_AGE_W] = age_q[entry*RSD_AGE_W+:RSD_AGE_W];
      if (alloc_onehot[entry]) begin
        age_d[entry*RSD_AGE_W+:RSD_AGE_W] = start_age[entry*RSD_AGE_W+:RSD_AGE_W];
      end else if (valid[entry] && !hold && (age_q[entry*RSD_AGE_W+:RSD_AGE_W] != age_max)) begin
        age_d[entry*RSD_AGE_W+:RSD_AGE_W] = age_q[entry*RSD_AGE_W+:RSD_AGE_W] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= {QUEUE_DEPTH * RSD_AGE_W{1'b0}};
      urgent_q <= {QUEUE_DEPTH{1'b0}};
      over_cap_q <= {QUEUE_DEPTH{1'b0}};
      age_err_q <= 1'b0;
    end else begin
      age_q <= age_d;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        urgent_q[entry] <= valid[entry] && !free[entry] && !alloc_onehot[entry] &&
            (age_q[entry*RSD_AGE_W+:RSD_AGE_W] >= cfg_urgent_age);
        over_cap_q[entry] <= valid[entry] && active[entry] && !alloc_onehot[entry] &&
            (age_q[entry*RSD_AGE_W+:RSD_AGE_W] >= cfg_age_cap);
      end
      age_err_q <= |over_cap_q;
    end
  end

  assign age_next = age_d;
  assign urgent   = urgent_q;
  assign age_err  = age_err_q;

endmodule
