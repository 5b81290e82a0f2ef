`timescale 1ps / 1ps

module rsd_axi_master #(
    parameter int ID_W = 8
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic [ID_W-1:0] awid,
    output logic [    31:0] awaddr,
    output logic [     7:0] awlen,
    output logic [     2:0] awsize,
    output logic [     1:0] awburst,
    output logic            awlock,
    output logic            awvalid,
    input  logic            awready,
    output logic [  1023:0] wdata,
    output logic [   127:0] wstrb,
    output logic            wlast,
    output logic            wvalid,
    input  logic            wready,
    input  logic [ID_W-1:0] bid,
    input  logic [     1:0] bresp,
    input  logic            bvalid,
    output logic            bready,
    output logic [ID_W-1:0] arid,
    output logic [    31:0] araddr,
    output logic [     7:0] arlen,
    output logic [     2:0] arsize,
    output logic [     1:0] arburst,
    output logic            arlock,
    output logic            arvalid,
    input  logic            arready,
    input  logic [ID_W-1:0] rid,
    input  logic [     1:0] rresp,
    input  logic            rlast,
    input  logic            rvalid,
    output logic            rready
);

  localparam int BUS_BYTES = 128;

  typedef enum logic [1:0] {
    FIXED = 2'd0,
    INCR  = 2'd1,
    WRAP  = 2'd2
  } burst_e;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic            lock;
  } request_t;

  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    logic          last;
  } beat_t;

  // KNOBS
  int unsigned aw_idle_pct = 0;  // chance to leave a channel idle for a clock
  int unsigned w_idle_pct = 0;
  int unsigned ar_idle_pct = 0;
  int unsigned r_ready_pct = 100;  // chance per clock that RREADY is high
  int unsigned b_ready_pct = 100;
  bit          w_before_aw = 1'b1;  // W beats may lead their AW
  bit          hold_r = 1'b0;  // RREADY low while set
  bit          hold_b = 1'b0;

  // Channel timing draws from its own generator, seeded from +SEED, because
  // always blocks do not share the test's random state.
  int unsigned random_state = 32'h2545_f491;

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) random_state ^= 32'(seed) * 32'h9e37_79b9;
    if (random_state == 0) random_state = 1;
  end

  function automatic bit chance(input int unsigned percent);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return (random_state % 100) < percent;
  endfunction

  // QUEUES AND COUNTS
  request_t aw_queue[$];
  request_t ar_queue[$];
  beat_t w_queue[$];
  int w_beats_per_write[$];  // beats of each queued write, AW order
  int w_beats_released = 0;  // W beats whose AW is handshaked

  longint unsigned aw_count = 0;
  longint unsigned w_count = 0;
  longint unsigned b_count = 0;
  longint unsigned ar_count = 0;
  longint unsigned r_count = 0;
  longint unsigned r_last_count = 0;

  // REQUEST ENTRY
  task automatic write(input logic [ID_W-1:0] id, input logic [31:0] addr, input int len, input int size,
                       input int burst, input logic [1023:0] data[$], input logic [127:0] strb[$],
                       input bit lock = 0);
    request_t request;
    beat_t beat;
    request.id = id;
    request.addr = addr;
    request.len = len[7:0];
    request.size = size[2:0];
    request.burst = burst[1:0];
    request.lock = lock;
    aw_queue.push_back(request);
    w_beats_per_write.push_back(len + 1);
    for (int k = 0; k <= len; k++) begin
      beat.data = data[k];
      beat.strb = strb[k];
      beat.last = (k == len);
      w_queue.push_back(beat);
    end
  endtask

  task automatic read(input logic [ID_W-1:0] id, input logic [31:0] addr, input int len, input int size,
                      input int burst, input bit lock = 0);
    request_t request;
    request.id = id;
    request.addr = addr;
    request.len = len[7:0];
    request.size = size[2:0];
    request.burst = burst[1:0];
    request.lock = lock;
    ar_queue.push_back(request);
  endtask

  function automatic logic [31:0] beat_address(input logic [31:0] addr, input int len, input int size,
                                               input int burst, input int k);
    logic [31:0] n, aligned, total, lower;
    n = 32'd1 << size;
    aligned = addr & ~(n - 1);
    if (burst == FIXED) return addr;
    if (burst == INCR) return (k == 0) ? addr : aligned + k * n;
    total = n * (len + 1);
    lower = addr & ~(total - 1);
    return lower + ((addr - lower + k * n) & (total - 1));
  endfunction

  // Byte lanes of beat k.
  function automatic logic [127:0] lane_mask(input logic [31:0] addr, input int len, input int size, input int burst,
                                             input int k);
    logic [31:0] first, last, n;
    logic [127:0] mask;
    n = 32'd1 << size;
    first = beat_address(addr, len, size, burst, k);
    last = (first & ~(n - 1)) + n - 1;
    mask = '0;
    for (int lane = int'(first[6:0]); lane <= int'(last[6:0]); lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  // Random payload for a burst. Without partial, each 32-byte column of the
  // burst is kept or dropped whole, so narrow beats still fill whole columns.
  task automatic random_write(input logic [ID_W-1:0] id, input logic [31:0] addr, input int len, input int size,
                              input int burst, input bit partial = 0, input int strobe_pct = 100);
    logic [1023:0] data[$];
    logic [127:0] strb[$];
    logic [127:0] lanes, keep;
    bit column_kept[int];
    int column_index;
    for (int k = 0; k <= len; k++) begin
      logic [1023:0] d;
      for (int word = 0; word < 32; word++) d[word*32+:32] = $urandom;
      lanes = lane_mask(addr, len, size, burst, k);
      keep = '0;
      for (int lane = 0; lane < 128; lane++) begin
        if (!lanes[lane]) continue;
        if (partial) begin
          keep[lane] = ($urandom_range(99) < strobe_pct);
        end else begin
          column_index = int'(((beat_address(addr, len, size, burst, k) & ~32'h7f) + lane) >> 5);
          if (!column_kept.exists(column_index)) column_kept[column_index] = ($urandom_range(99) < strobe_pct);
          keep[lane] = column_kept[column_index];
        end
      end
      data.push_back(d);
      strb.push_back(keep);
    end
    write(id, addr, len, size, burst, data, strb);
  endtask

  function automatic int pending();
    return aw_queue.size() + ar_queue.size() + w_queue.size();
  endfunction

  function automatic void flush();
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    w_beats_per_write.delete();
    w_beats_released = 0;
  endfunction

  // AW CHANNEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        void'(aw_queue.pop_front());
        w_beats_released += w_beats_per_write.pop_front();
        aw_count++;
      end
      if (!awvalid || awready) begin
        if (aw_queue.size() > 0 && !chance(aw_idle_pct)) begin
          awvalid <= 1'b1;
          awid <= aw_queue[0].id;
          awaddr <= aw_queue[0].addr;
          awlen <= aw_queue[0].len;
          awsize <= aw_queue[0].size;
          awburst <= aw_queue[0].burst;
          awlock <= aw_queue[0].lock;
        end else begin
          awvalid <= 1'b0;
        end
      end
    end
  end

  // W CHANNEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      if (wvalid && wready) begin
        void'(w_queue.pop_front());
        w_beats_released--;
        w_count++;
      end
      if (!wvalid || wready) begin
        if (w_queue.size() > 0 && (w_before_aw || w_beats_released > 0) && !chance(w_idle_pct)) begin
          wvalid <= 1'b1;
          wdata <= w_queue[0].data;
          wstrb <= w_queue[0].strb;
          wlast <= w_queue[0].last;
        end else begin
          wvalid <= 1'b0;
        end
      end
    end
  end

  // AR CHANNEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        void'(ar_queue.pop_front());
        ar_count++;
      end
      if (!arvalid || arready) begin
        if (ar_queue.size() > 0 && !chance(ar_idle_pct)) begin
          arvalid <= 1'b1;
          arid <= ar_queue[0].id;
          araddr <= ar_queue[0].addr;
          arlen <= ar_queue[0].len;
          arsize <= ar_queue[0].size;
          arburst <= ar_queue[0].burst;
          arlock <= ar_queue[0].lock;
        end else begin
          arvalid <= 1'b0;
        end
      end
    end
  end

  // R AND B READY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        r_count++;
        if (rlast) r_last_count++;
      end
      if (bvalid && bready) b_count++;
      rready <= !hold_r && chance(r_ready_pct);
      bready <= !hold_b && chance(b_ready_pct);
    end
  end

endmodule
