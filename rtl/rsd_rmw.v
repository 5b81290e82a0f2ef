// Per-PC read-merge-write control for write columns with missing strobes.
module rsd_rmw #(
    parameter integer QUEUE_DEPTH = 32
) (
    clk,
    rst_n,
    rq_wr_part,
    rq_wr_older,
    rmw_alloc_valid,
    rmw_alloc_wentry,
    rq_rmw_ready,
    rq_rmw_rentry,
    rq_rmw_done,
    rmw_copy_valid,
    rmw_copy_rentry,
    rmw_copy_wentry,
    rmw_busy,
    rmw_stat_start
);

  `include "rsd_defs.vh"

  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  input wire clk;
  input wire rst_n;

  // PARTIAL WRITES FROM RSD_RQ
  input wire [QUEUE_DEPTH-1:0] rq_wr_part;
  input wire [QUEUE_DEPTH*QUEUE_DEPTH-1:0] rq_wr_older;

  // RMW READ ALLOCATION
  output wire rmw_alloc_valid;
  output wire [ENTRY_W-1:0] rmw_alloc_wentry;
  input wire rq_rmw_ready;
  input wire [ENTRY_W-1:0] rq_rmw_rentry;

  // FILL COPY
  input wire [QUEUE_DEPTH-1:0] rq_rmw_done;
  output wire rmw_copy_valid;
  output wire [ENTRY_W-1:0] rmw_copy_rentry;
  output wire [ENTRY_W-1:0] rmw_copy_wentry;

  // STATUS
  output wire rmw_busy;
  output wire rmw_stat_start;

  // RECORDS
  // One record per RMW read entry names the write entry it fills. A second
  // vector per write entry marks writes that already have one.
  reg [QUEUE_DEPTH-1:0] record_valid_q;
  reg [ENTRY_W-1:0] record_wentry_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] write_held_q;

  // ALLOCATION PICK
  // The pick is registered. An entry taken this clock is masked out of the
  // next pick, because rq_wr_part drops only in the following clock.
  reg pick_valid_q;
  reg [ENTRY_W-1:0] pick_wentry_q;
  wire alloc_take;
  wire [QUEUE_DEPTH-1:0] alloc_onehot;
  wire [QUEUE_DEPTH-1:0] candidate;
  wire [QUEUE_DEPTH-1:0] oldest;
  reg [ENTRY_W-1:0] oldest_index;

  // The registered pick is one clock old, so it is dropped when an older write has turned partial
  // since. Allocating to the younger write would break the oldest-first rule.
  wire [QUEUE_DEPTH-1:0] eligible = rq_wr_part & ~write_held_q;
  wire [QUEUE_DEPTH-1:0] older_than_pick = rq_wr_older[pick_wentry_q*QUEUE_DEPTH+:QUEUE_DEPTH];
  wire older_waiting = |(eligible & older_than_pick);

  assign rmw_alloc_valid = pick_valid_q & eligible[pick_wentry_q] & ~older_waiting;
  assign rmw_alloc_wentry = pick_wentry_q;
  assign alloc_take = rmw_alloc_valid & rq_rmw_ready;
  assign alloc_onehot = {{(QUEUE_DEPTH - 1) {1'b0}}, alloc_take} << pick_wentry_q;
  assign candidate = rq_wr_part & ~write_held_q & ~alloc_onehot;

  genvar i;
  generate
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin : g_oldest
      assign oldest[i] = candidate[i] & ~|(candidate & rq_wr_older[i*QUEUE_DEPTH+:QUEUE_DEPTH]);
    end
  endgenerate

  // The age matrix leaves exactly one oldest candidate, so an OR of the
  // indices encodes it.
  integer e;
  always @(*) begin
    oldest_index = {ENTRY_W{1'b0}};
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      oldest_index = oldest_index | ({ENTRY_W{oldest[e]}} & e[ENTRY_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_wentry_q <= {ENTRY_W{1'b0}};
    end else begin
      pick_valid_q  <= |candidate;
      pick_wentry_q <= oldest_index;
    end
  end

  // COPY PICK
  // Done RMW reads are copied one per clock in round-robin order from the
  // entry after the last copy.
  reg copy_valid_q;
  reg [ENTRY_W-1:0] copy_rentry_q;
  reg [ENTRY_W-1:0] copy_wentry_q;
  wire [QUEUE_DEPTH-1:0] copy_onehot;
  wire [QUEUE_DEPTH-1:0] copy_ready;
  wire [QUEUE_DEPTH-1:0] copy_upper;
  wire [QUEUE_DEPTH-1:0] copy_choice;
  wire [QUEUE_DEPTH-1:0] copy_first;
  reg [ENTRY_W-1:0] copy_index;

  assign rmw_copy_valid = copy_valid_q;
  assign rmw_copy_rentry = copy_rentry_q;
  assign rmw_copy_wentry = copy_wentry_q;

  assign copy_onehot = {{(QUEUE_DEPTH - 1) {1'b0}}, copy_valid_q} << copy_rentry_q;
  assign copy_ready = rq_rmw_done & record_valid_q & ~copy_onehot;
  assign copy_upper = copy_ready & ~(({{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1} << copy_rentry_q << 1) -
      {{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1});
  assign copy_choice = (|copy_upper) ? copy_upper : copy_ready;
  assign copy_first = copy_choice & ~(copy_choice -{{(QUEUE_DEPTH - 1) {1'b0}}, 1'b1});

  integer copy_entry;

  always @(*) begin
    copy_index = {ENTRY_W{1'b0}};
    for (copy_entry = 0; copy_entry < QUEUE_DEPTH; copy_entry = copy_entry + 1) begin
      copy_index = copy_index | ({ENTRY_W{copy_first[copy_entry]}} & copy_entry[ENTRY_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q  <= 1'b0;
      copy_rentry_q <= {ENTRY_W{1'b0}};
      copy_wentry_q <= {ENTRY_W{1'b0}};
    end else begin
      copy_valid_q  <= |copy_ready;
      copy_rentry_q <= copy_index;
      copy_wentry_q <= record_wentry_q[copy_index];
    end
  end

  // RECORD UPDATE
  // A copy frees its record in the clock it is on the port. A new record
  // for the same read entry in that clock wins.
  wire [QUEUE_DEPTH-1:0] record_set;
  wire [QUEUE_DEPTH-1:0] write_copied;

  assign record_set   = {{(QUEUE_DEPTH - 1) {1'b0}}, alloc_take} << rq_rmw_rentry;
  assign write_copied = {{(QUEUE_DEPTH - 1) {1'b0}}, copy_valid_q} << copy_wentry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= {QUEUE_DEPTH{1'b0}};
      write_held_q   <= {QUEUE_DEPTH{1'b0}};
    end else begin
      record_valid_q <= (record_valid_q & ~copy_onehot) | record_set;
      write_held_q   <= (write_held_q & ~write_copied) | alloc_onehot;
    end
  end

  generate
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin : g_record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          record_wentry_q[i] <= {ENTRY_W{1'b0}};
        end else if (record_set[i]) begin
          record_wentry_q[i] <= pick_wentry_q;
        end
      end
    end
  endgenerate

  // STATUS
  assign rmw_busy = (|record_valid_q) | pick_valid_q;
  assign rmw_stat_start = alloc_take;

endmodule
