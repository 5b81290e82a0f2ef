// Free read-queue side around rsd_rmw for the order and progress proofs.
module rmw_order_harness #(
    parameter integer QUEUE_DEPTH = 4,
    parameter integer COPY_BOUND = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] rq_wr_part,
    input logic rq_rmw_ready,
    input logic [$clog2(QUEUE_DEPTH)-1:0] rq_rmw_rentry,
    input logic [QUEUE_DEPTH-1:0] rq_rmw_done,
    input logic new_valid,  // a write chunk takes a new entry
    input logic [$clog2(QUEUE_DEPTH)-1:0] new_entry,
    input logic free_valid,  // a write entry is freed
    input logic [$clog2(QUEUE_DEPTH)-1:0] free_entry
);

  localparam integer QD = QUEUE_DEPTH;
  localparam integer ENTRY_W = $clog2(QUEUE_DEPTH);

  // WRITE QUEUE MODEL
  // older_q[i][j] is set when entry j is older than entry i.
  logic [QD-1:0] valid_q;
  logic [QD-1:0] older_q[QD];
  logic [QD*QD-1:0] rq_wr_older;
  logic [QD-1:0] new_onehot, free_onehot;

  assign new_onehot = QD'(new_valid) << new_entry;
  assign free_onehot = QD'(free_valid) << free_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int i = 0; i < QD; i++) older_q[i] <= '0;
    end else begin
      valid_q <= (valid_q & ~free_onehot) | new_onehot;
      for (int i = 0; i < QD; i++) begin
        if (new_onehot[i]) begin
          older_q[i] <= valid_q & ~free_onehot;
        end else begin
          older_q[i] <= older_q[i] & ~new_onehot;
        end
      end
    end
  end

  genvar i, j;
  generate
    for (i = 0; i < QD; i = i + 1) begin : g_older
      assign rq_wr_older[i*QD+:QD] = valid_q[i] ? (older_q[i] & valid_q) : '0;
    end
  endgenerate

  // DESIGN
  logic rmw_alloc_valid;
  logic [ENTRY_W-1:0] rmw_alloc_wentry;
  logic rmw_copy_valid;
  logic [ENTRY_W-1:0] rmw_copy_rentry;
  logic [ENTRY_W-1:0] rmw_copy_wentry;
  logic rmw_busy;
  logic rmw_stat_start;

  rsd_rmw #(
      .QUEUE_DEPTH(QD)
  ) u_rmw (
      .clk(clk),
      .rst_n(rst_n),
      .rq_wr_part(rq_wr_part),
      .rq_wr_older(rq_wr_older),
      .rmw_alloc_valid(rmw_alloc_valid),
      .rmw_alloc_wentry(rmw_alloc_wentry),
      .rq_rmw_ready(rq_rmw_ready),
      .rq_rmw_rentry(rq_rmw_rentry),
      .rq_rmw_done(rq_rmw_done),
      .rmw_copy_valid(rmw_copy_valid),
      .rmw_copy_rentry(rmw_copy_rentry),
      .rmw_copy_wentry(rmw_copy_wentry),
      .rmw_busy(rmw_busy),
      .rmw_stat_start(rmw_stat_start)
  );

  rsd_rmw_formal_props #(
      .QUEUE_DEPTH(QD),
      .COPY_BOUND(COPY_BOUND)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .rq_wr_part(rq_wr_part),
      .rq_wr_older(rq_wr_older),
      .rmw_alloc_valid(rmw_alloc_valid),
      .rmw_alloc_wentry(rmw_alloc_wentry),
      .rq_rmw_ready(rq_rmw_ready),
      .rq_rmw_rentry(rq_rmw_rentry),
      .rq_rmw_done(rq_rmw_done),
      .rmw_copy_valid(rmw_copy_valid),
      .rmw_copy_rentry(rmw_copy_rentry),
      .rmw_copy_wentry(rmw_copy_wentry)
  );

  // RESET
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  // ENVIRONMENT RULES
  logic [QD-1:0] done_q;
  logic [QD-1:0] copied_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      copied_q <= '0;
    end else begin
      done_q <= rq_rmw_done;
      copied_q <= QD'(rmw_copy_valid) << rmw_copy_rentry;
    end
  end

  always @(*) begin
    assume (rst_n == !first_q);

    // A write chunk takes a free entry, and an entry leaves only with its
    // partial columns filled and no RMW read open.
    if (new_valid) assume (!valid_q[new_entry]);
    if (free_valid) begin
      assume (valid_q[free_entry]);
      assume (!rq_wr_part[free_entry] && !u_props.write_open_q[free_entry]);
      assume (!(new_valid && new_entry == free_entry));
    end

    // A partial write is a valid entry with no RMW read. A merge can make an
    // older entry partial at any time.
    assume ((rq_wr_part & ~(valid_q & ~u_props.write_open_q)) == '0);

    // The read entry offered is not holding an RMW read.
    if (rq_rmw_ready) assume (!u_props.read_busy_q[rq_rmw_rentry]);

    // Done only for an RMW read, and held until its copy frees the entry.
    assume ((rq_rmw_done & ~u_props.read_busy_q) == '0);
    assume ((done_q & ~copied_q & u_props.read_busy_q & ~rq_rmw_done) == '0);
  end

  // INDUCTION INVARIANTS
  logic [QD-1:0] owner[QD];  // [write][read]

  generate
    for (i = 0; i < QD; i = i + 1) begin : g_owner
      for (j = 0; j < QD; j = j + 1) begin : g_read
        assign owner[i][j] = u_props.read_busy_q[j] && u_props.read_write_q[j] == i;
      end
    end
  endgenerate

  // The design's records match the shadow, and the age order is strict.
  always @(posedge clk) begin
    if (rst_n) begin
      a_records : assert (u_rmw.record_valid_q == u_props.read_busy_q);
      a_held : assert (u_rmw.write_held_q == u_props.write_open_q);
      for (int r = 0; r < QD; r++) begin
        if (u_props.read_busy_q[r]) begin
          assert (u_rmw.record_wentry_q[r] == u_props.read_write_q[r]);
          assert (u_props.write_open_q[u_props.read_write_q[r]]);
          for (int other = 0; other < QD; other++) begin
            if (other != r && u_props.read_busy_q[other]) begin
              assert (u_props.read_write_q[other] != u_props.read_write_q[r]);
            end
          end
        end
      end
      for (int w = 0; w < QD; w++) begin
        if (u_props.write_open_q[w]) begin
          assert (|owner[w]);
        end
      end
      for (int a = 0; a < QD; a++) begin
        assert (!older_q[a][a] || !valid_q[a]);
        for (int b = 0; b < QD; b++) begin
          if (a != b && valid_q[a] && valid_q[b]) begin
            assert (older_q[a][b] != older_q[b][a]);
            for (int c = 0; c < QD; c++) begin
              if (valid_q[c] && older_q[a][b] && older_q[b][c]) begin
                assert (older_q[a][c]);
              end
            end
          end
        end
      end
    end
  end

endmodule
