module tb_ctl;

  `include "rsd_defs.vh"

  parameter integer NUM_BANKS = 48;
  parameter integer QUEUE_DEPTH = 32;
  parameter integer AXI_ID_W = 8;
  parameter integer ROW_W = 15;

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int NPC = RSD_NUM_PC;
  localparam int NPORT = RSD_NUM_PC * RSD_NUM_SLOTS;

  // Values of the specification
  localparam int TIMING_RESET[20] = '{
      12, 12, 25, 36, 2, 4, 12, 2, 4, 10, 7, 11, 18, 128, 280, 7, 288, 12, 12, 3120
  };
  localparam int MASK_RESET[5] = '{'h0421, 'h0842, 'h1084, 'h2108, 'h4210};
  localparam int ACK_BOUND = 96;  // PHY update ack with no bank at the forced level
  localparam int REFAB_CLOCKS = 140;  // tRFCab
  localparam int HOLD_LIMIT = 400;  // 1 us
  localparam int MRD_CLOCKS = 6;
  localparam int RP_CLOCKS = 6;
  localparam int ERROR_BITS = 'h1f;
  localparam int AGE_BOUND_BIT = 'h10;
  localparam int WINDOW = 32;  // clocks of one direction when both hold urgent entries
  localparam int WINDOW_REACH = 30;
  localparam int QUIESCE_CLOCKS = 96;
  localparam int AGE_CAP_RESET = 10240;
  localparam int FALLBACK_BANKS = 8;  // the most banks that pay by REFpb at one tick
  localparam int REQUEST_GAP = 5;  // clocks between two refresh commands of a PC in a burst
  localparam int PICK_LAG = 3;  // clocks from the end of tRREFD to a REFpb that waits for it
  localparam int EXTEND_SLACK = 4;  // clocks a window extension adds to the column reach
  // Clocks from a write of a timing, AGE_CAP, UPDATE_INTERVAL or CTRL to a settled threshold and
  // AGE_BOUND error, the longest search of 32 ticks included.
  localparam int SERVICE_SETTLE = 45;

  // CLOCK AND RESET
  bit clk = 1'b0;
  bit rst_n = 1'b1;
  longint now = 0;

  always #5 clk = ~clk;

  // APB
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [RSD_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // PSEUDO-CHANNEL AND PHY SIDE, DRIVEN BY THE BENCH
  logic [NPC-1:0] pc_in_sr;
  logic [NPC*2-1:0] pc_rate;
  logic [NPC-1:0] pc_debt_err;
  logic [NPC-1:0] pc_age_err;
  logic axi_decerr;
  logic [31:0] axi_decerr_addr;
  logic [NPC-1:0] phy_row_valid;
  logic [NPC*RSD_ROW_CMD_W-1:0] phy_row_cmd;
  logic [NPORT-1:0] phy_col_valid;
  logic [NPORT-1:0] phy_col_write;
  logic [NPC*RSD_NUM_SLOTS-1:0] pc_stat_row_hit;
  logic [NPC*2*RSD_CHUNK_COLS-1:0] pc_stat_forward;
  logic [NPC-1:0] pc_stat_merge;
  logic [NPC-1:0] pc_stat_rmw;
  logic [NPC-1:0] pc_stat_turnaround;
  logic phy_init_complete;
  logic phy_update_req;
  logic ctrl_update_ack;
  logic [NPC-1:0] pc_quiet;
  logic [NPC-1:0] pc_init_ack;
  logic [NPC-1:0] ref_forced_any;

  // BETWEEN THE TWO UNITS
  wire init_ready;
  wire init_busy;
  wire init_in_update;
  wire init_update_err;
  wire [31:0] init_table_rdata;
  wire cfg_init_start;
  wire cfg_sr_req;
  wire [RSD_POLICY_W-1:0] cfg_row_policy;
  wire [RSD_TIMER_W-1:0] cfg_timing[19];
  wire [RSD_REFI_W-1:0] cfg_t_refi;
  wire [ROW_W-1:0] cfg_mask[5];
  wire [7:0] cfg_temp_2x;
  wire [7:0] cfg_temp_4x;
  wire [3:0] cfg_temp_hyst;
  wire [15:0] cfg_sr_idle;
  wire [ENTRY_W:0] cfg_wr_high;
  wire [ENTRY_W:0] cfg_wr_low;
  wire [RSD_AGE_W-1:0] cfg_age_cap;
  wire [RSD_AGE_W-1:0] cfg_urgent_age;
  wire [ENTRY_W:0] cfg_rmw_reserve;
  wire [23:0] cfg_update_interval;
  wire [RSD_TIMER_W-1:0] cfg_idle_close;
  wire [5:0] cfg_table_len;
  wire csr_table_we;
  wire [4:0] csr_table_addr;
  wire [31:0] csr_table_wdata;

  // INITIALIZATION OUTPUTS
  wire phy_update_ack;
  wire ctrl_update_req;
  wire [NPC-1:0] init_req_valid;
  wire [RSD_ROW_CMD_W-1:0] init_req_cmd;
  wire [RSD_MR_NUM_W-1:0] init_req_mr;
  wire [RSD_MR_VALUE_W-1:0] init_req_value;
  wire init_stop;
  wire init_ref_enable;
  wire init_ref_forced;

  rsd_csr #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .AXI_ID_W   (AXI_ID_W),
      .ROW_W      (ROW_W)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .init_ready         (init_ready),
      .init_busy          (init_busy),
      .init_in_update     (init_in_update),
      .init_update_err    (init_update_err),
      .init_table_rdata   (init_table_rdata),
      .pc_in_sr           (pc_in_sr),
      .pc_rate            (pc_rate),
      .pc_debt_err        (pc_debt_err),
      .pc_age_err         (pc_age_err),
      .axi_decerr         (axi_decerr),
      .axi_decerr_addr    (axi_decerr_addr),
      .phy_row_valid      (phy_row_valid),
      .phy_row_cmd        (phy_row_cmd),
      .phy_col_valid      (phy_col_valid),
      .phy_col_write      (phy_col_write),
      .pc_stat_row_hit    (pc_stat_row_hit),
      .pc_stat_forward    (pc_stat_forward),
      .pc_stat_merge      (pc_stat_merge),
      .pc_stat_rmw        (pc_stat_rmw),
      .pc_stat_turnaround (pc_stat_turnaround),
      .cfg_init_start     (cfg_init_start),
      .cfg_sr_req         (cfg_sr_req),
      .cfg_row_policy     (cfg_row_policy),
      .cfg_t_rcd          (cfg_timing[0]),
      .cfg_t_rp           (cfg_timing[1]),
      .cfg_t_ras          (cfg_timing[2]),
      .cfg_t_rc           (cfg_timing[3]),
      .cfg_t_rrds         (cfg_timing[4]),
      .cfg_t_rrdl         (cfg_timing[5]),
      .cfg_t_faw          (cfg_timing[6]),
      .cfg_t_ccdl         (cfg_timing[7]),
      .cfg_t_rtp          (cfg_timing[8]),
      .cfg_t_rd2wr        (cfg_timing[9]),
      .cfg_t_wr2rds       (cfg_timing[10]),
      .cfg_t_wr2rdl       (cfg_timing[11]),
      .cfg_t_wr2pre       (cfg_timing[12]),
      .cfg_t_rfcpb        (cfg_timing[13]),
      .cfg_t_rfcab        (cfg_timing[14]),
      .cfg_t_rrefd        (cfg_timing[15]),
      .cfg_t_xs           (cfg_timing[16]),
      .cfg_t_ckesr        (cfg_timing[17]),
      .cfg_t_mrd          (cfg_timing[18]),
      .cfg_t_refi         (cfg_t_refi),
      .cfg_mask_pc        (cfg_mask[0]),
      .cfg_mask_bg0       (cfg_mask[1]),
      .cfg_mask_bg1       (cfg_mask[2]),
      .cfg_mask_ba0       (cfg_mask[3]),
      .cfg_mask_ba1       (cfg_mask[4]),
      .cfg_temp_2x        (cfg_temp_2x),
      .cfg_temp_4x        (cfg_temp_4x),
      .cfg_temp_hyst      (cfg_temp_hyst),
      .cfg_sr_idle        (cfg_sr_idle),
      .cfg_wr_high        (cfg_wr_high),
      .cfg_wr_low         (cfg_wr_low),
      .cfg_age_cap        (cfg_age_cap),
      .cfg_urgent_age     (cfg_urgent_age),
      .cfg_rmw_reserve    (cfg_rmw_reserve),
      .cfg_update_interval(cfg_update_interval),
      .cfg_idle_close     (cfg_idle_close),
      .cfg_table_len      (cfg_table_len),
      .csr_table_we       (csr_table_we),
      .csr_table_addr     (csr_table_addr),
      .csr_table_wdata    (csr_table_wdata)
  );

  rsd_init u_init (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_init_start     (cfg_init_start),
      .cfg_table_len      (cfg_table_len),
      .cfg_update_interval(cfg_update_interval),
      .csr_table_we       (csr_table_we),
      .csr_table_addr     (csr_table_addr),
      .csr_table_wdata    (csr_table_wdata),
      .init_table_rdata   (init_table_rdata),
      .phy_init_complete  (phy_init_complete),
      .phy_update_req     (phy_update_req),
      .phy_update_ack     (phy_update_ack),
      .ctrl_update_req    (ctrl_update_req),
      .ctrl_update_ack    (ctrl_update_ack),
      .pc_quiet           (pc_quiet),
      .pc_init_ack        (pc_init_ack),
      .ref_forced_any     (ref_forced_any),
      .init_req_valid     (init_req_valid),
      .init_req_cmd       (init_req_cmd),
      .init_req_mr        (init_req_mr),
      .init_req_value     (init_req_value),
      .init_stop          (init_stop),
      .init_ready         (init_ready),
      .init_busy          (init_busy),
      .init_in_update     (init_in_update),
      .init_update_err    (init_update_err),
      .init_ref_enable    (init_ref_enable),
      .init_ref_forced    (init_ref_forced)
  );

  // ERRORS
  string test_name;
  int seed;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $display("ERROR clock %0d: %s", now, msg);
  endfunction

  // RANDOM SOURCE
  int unsigned rng_state = 32'h2545_f491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // REGISTER MAP OF THE SPECIFICATION
  localparam int R_CTRL = 'h000;
  localparam int R_STATUS = 'h004;
  localparam int R_ERROR = 'h008;
  localparam int R_ERROR_ENABLE = 'h00c;
  localparam int R_DECODE_ADDR = 'h010;
  localparam int R_CONFIG = 'h014;
  localparam int R_TIMING = 'h040;
  localparam int R_MASK = 'h0a0;
  localparam int R_TEMP = 'h0c0;
  localparam int R_SR_IDLE = 'h0c4;
  localparam int R_WATERMARK = 'h0c8;
  localparam int R_AGE_CAP = 'h0cc;
  localparam int R_RMW_RESERVE = 'h0d0;
  localparam int R_UPDATE_INTERVAL = 'h0d4;
  localparam int R_IDLE_CLOSE = 'h0d8;
  localparam int R_INIT_LEN = 'h0dc;
  localparam int R_TABLE = 'h100;
  localparam int R_COUNTER = 'h200;
  localparam int NUM_COUNTERS = 12;

  localparam int KIND_WAIT = 0;
  localparam int KIND_MRS = 1;
  localparam int KIND_PREA = 2;
  localparam int KIND_REFAB = 3;
  localparam int TABLE_FIELDS = 'hc0ff_ffff;  // bits 29:24 are reserved

  // register classes
  localparam int C_UNMAPPED = 0;
  localparam int C_RW = 1;
  localparam int C_RO = 2;
  localparam int C_W1C = 3;
  localparam int C_CTRL = 4;

  function automatic bit is_timing(int offset);
    return offset >= R_TIMING && offset < R_TIMING + 80;
  endfunction

  function automatic bit is_mask(int offset);
    return offset >= R_MASK && offset < R_MASK + 20;
  endfunction

  function automatic bit is_table(int offset);
    return offset >= R_TABLE && offset < R_TABLE + 128;
  endfunction

  function automatic bit is_counter(int offset);
    return offset >= R_COUNTER && offset < R_COUNTER + 'h80 && ((offset >> 2) & 'hf) < NUM_COUNTERS;
  endfunction

  function automatic int reg_class(int offset);
    if (offset == R_CTRL) return C_CTRL;
    if (offset == R_STATUS || offset == R_DECODE_ADDR || offset == R_CONFIG || is_counter(offset))
      return C_RO;
    if (offset == R_ERROR) return C_W1C;
    if (offset == R_ERROR_ENABLE || is_timing(offset) || is_mask(offset) || is_table(offset)) return C_RW;
    if (offset >= R_TEMP && offset <= R_INIT_LEN) return C_RW;
    return C_UNMAPPED;
  endfunction

  function automatic bit lockable(int offset);
    return is_timing(offset) || is_mask(offset) || is_table(offset) || offset == R_INIT_LEN;
  endfunction

  // Bits that hold a field and read back as written
  function automatic int unsigned field_mask(int offset);
    if (is_timing(offset)) return (offset == R_TIMING + 76) ? 'h1fff : 'h1ff;
    if (is_mask(offset)) return (1 << ROW_W) - 1;
    if (is_table(offset)) return TABLE_FIELDS;
    case (offset)
      R_CTRL: return 'h0f;
      R_ERROR_ENABLE: return ERROR_BITS;
      R_TEMP: return 'hf_ffff;
      R_SR_IDLE: return 'hffff;
      R_WATERMARK: return 'h3f3f;
      R_AGE_CAP: return 'h3fff;
      R_RMW_RESERVE: return 'h3f;
      R_UPDATE_INTERVAL: return 'hff_ffff;
      R_IDLE_CLOSE: return 'h1ff;
      R_INIT_LEN: return 'h3f;
      default: return 0;
    endcase
  endfunction

  // MODEL OF THE REGISTERS
  int unsigned m_ctrl;
  int unsigned m_error;
  int unsigned m_error_enable;
  int unsigned m_decode_addr;
  int unsigned m_timing[20];
  int unsigned m_mask[5];
  int unsigned m_temp;
  int unsigned m_sr_idle;
  int unsigned m_watermark;
  int unsigned m_age_cap;
  int unsigned m_rmw_reserve;
  int unsigned m_interval;
  longint kept_interval;  // interval of an update that a later write did not cancel, or -1
  longint kept_since;
  int unsigned m_idle_close;
  int unsigned m_init_len;
  int unsigned m_table[32];
  int unsigned m_table_known[32];  // bits of an entry the specification gives
  int unsigned m_counter[NPC][NUM_COUNTERS];

  function automatic int unsigned default_entry(int n);
    case (n)
      0: return (KIND_WAIT << 30) | 149;
      1: return KIND_PREA << 30;
      2: return (KIND_WAIT << 30) | MRD_CLOCKS;
      10, 11: return KIND_REFAB << 30;
      default: return (n >= 3 && n <= 9) ? ((KIND_MRS << 30) | ((n - 3) << 8)) : 0;
    endcase
  endfunction

  function automatic int unsigned default_known(int n);
    if (n == 0 || n == 2) return 'hc0ff_ffff;
    if (n >= 3 && n <= 9) return 'hc000_0f00;  // the MR values are the PHY vendor's
    if (n < 12) return 'hc000_0000;
    return 0;
  endfunction

  function automatic void model_registers_reset();
    m_ctrl = 'h8;
    m_error = 0;
    m_error_enable = ERROR_BITS;
    service_settle_at = now + SERVICE_SETTLE;
    age_bound_unknown = 0;
    m_decode_addr = 0;
    foreach (m_timing[n]) m_timing[n] = TIMING_RESET[n];
    foreach (m_mask[n]) m_mask[n] = MASK_RESET[n] & ((1 << ROW_W) - 1);
    m_temp = 'h2_5f55;
    m_sr_idle = 0;
    m_watermark = ((QUEUE_DEPTH / 4) << 8) | (QUEUE_DEPTH * 3 / 4);
    m_age_cap = AGE_CAP_RESET;
    m_rmw_reserve = 2;
    m_interval = 0;
    kept_interval = -1;
    kept_since = 0;
    m_idle_close = 64;
    m_init_len = 12;
    for (int n = 0; n < 32; n++) begin
      m_table[n] = default_entry(n);
      m_table_known[n] = default_known(n);
    end
    for (int p = 0; p < NPC; p++) for (int n = 0; n < NUM_COUNTERS; n++) m_counter[p][n] = 0;
  endfunction

  function automatic bit locked();
    return m_ctrl[0];
  endfunction

  function automatic int unsigned status_now();
    return {23'd0, pc_rate[3:2], pc_rate[1:0], pc_in_sr, init_in_update, init_busy, init_ready};
  endfunction

  function automatic int unsigned config_value();
    return (ROW_W << 20) | (AXI_ID_W << 16) | (QUEUE_DEPTH << 8) | NUM_BANKS;
  endfunction

  // Value a read must return, and the bits of it that are known
  function automatic int unsigned model_read(int offset, output int unsigned known);
    known = 'hffff_ffff;
    if (is_timing(offset)) return m_timing[(offset-R_TIMING)>>2];
    if (is_mask(offset)) return m_mask[(offset-R_MASK)>>2];
    if (is_table(offset)) begin
      known = m_table_known[(offset-R_TABLE)>>2] | ~TABLE_FIELDS;
      return m_table[(offset-R_TABLE)>>2];
    end
    if (is_counter(offset)) return m_counter[(offset-R_COUNTER)>>6][((offset-R_COUNTER)>>2)&'hf];
    case (offset)
      R_CTRL: return m_ctrl;
      R_STATUS: return status_now();
      R_ERROR: begin
        if (age_bound_unknown) known = ~AGE_BOUND_BIT;
        return m_error;
      end
      R_ERROR_ENABLE: return m_error_enable;
      R_DECODE_ADDR: return m_decode_addr;
      R_CONFIG: return config_value();
      R_TEMP: return m_temp;
      R_SR_IDLE: return m_sr_idle;
      R_WATERMARK: return m_watermark;
      R_AGE_CAP: return m_age_cap;
      R_RMW_RESERVE: return m_rmw_reserve;
      R_UPDATE_INTERVAL: return m_interval;
      R_IDLE_CLOSE: return m_idle_close;
      R_INIT_LEN: return m_init_len;
      default: begin
        known = 0;
        return 0;
      end
    endcase
  endfunction

  function automatic int unsigned byte_mask(int strb);
    int unsigned m = 0;
    for (int k = 0; k < 4; k++) if (strb[k]) m |= 'hff << (8 * k);
    return m;
  endfunction

  function automatic int unsigned merged(int offset, int unsigned data, int strb);
    int unsigned known;
    int unsigned old = model_read(offset, known);
    return (old & ~byte_mask(strb)) | (data & byte_mask(strb));
  endfunction

  function automatic bit expected_error(bit write, int offset, int unsigned data, int strb);
    int c = reg_class(offset);
    if (c == C_UNMAPPED) return 1;
    if (!write) return 0;
    if (c == C_RO) return 1;
    if (locked() && lockable(offset)) return 1;
    if (offset == R_RMW_RESERVE && (merged(offset, data, strb) & 'h3f) == 0) return 1;
    return 0;
  endfunction

  bit counter_clear_now;  // a counter clear completes in the clock that ends

  function automatic void model_write(int offset, int unsigned data, int strb);
    int unsigned value = merged(offset, data, strb) & field_mask(offset);
    if (is_timing(offset) || offset == R_AGE_CAP || offset == R_UPDATE_INTERVAL || offset == R_CTRL)
      service_settle_at = now + SERVICE_SETTLE;
    if (is_timing(offset)) m_timing[(offset-R_TIMING)>>2] = value;
    else if (is_mask(offset)) m_mask[(offset-R_MASK)>>2] = value;
    else if (is_table(offset)) begin
      m_table[(offset-R_TABLE)>>2] = value;
      m_table_known[(offset-R_TABLE)>>2] |= byte_mask(strb);
    end else begin
      case (offset)
        R_CTRL: begin
          if ((value & 1) && !m_ctrl[0]) init_write_clock = now;
          m_ctrl = (value & 'he) | (m_ctrl & 1) | (value & 1);
          if (merged(offset, data, strb) & 'h10) counter_clear_now = 1;
        end
        // write one to clear, only in the bytes the strobes select
        R_ERROR: begin
          m_error &= ~(data & byte_mask(strb) & ERROR_BITS);
          if ((data & byte_mask(strb) & AGE_BOUND_BIT) && now >= service_settle_at) age_bound_unknown = 0;
        end
        R_ERROR_ENABLE: m_error_enable = value;
        R_TEMP: m_temp = value;
        R_SR_IDLE: m_sr_idle = value;
        R_WATERMARK: m_watermark = value;
        R_AGE_CAP: m_age_cap = value;
        R_RMW_RESERVE: m_rmw_reserve = value;
        // A write does not cancel an update already under way, which keeps the interval it started on.
        R_UPDATE_INTERVAL: begin
          if (init_in_update || interval_due()) begin
            kept_interval = m_interval;
            kept_since = now;
          end
          m_interval = value;
        end
        R_IDLE_CLOSE: m_idle_close = value;
        R_INIT_LEN: m_init_len = value;
        default: ;
      endcase
    end
  endfunction

  // A watermark or reserve above the queue depth acts as the depth.
  function automatic int queue_limit(int unsigned value);
    return (value > QUEUE_DEPTH) ? QUEUE_DEPTH : int'(value);
  endfunction

  // SERVICE TIME OF THE SPECIFICATION
  // S from the timing registers, in clocks, or -1 when no tick count up to 32 closes the sum.
  longint service_settle_at;
  bit age_bound_unknown;  // ERROR.AGE_BOUND may have been set in a settling window

  function automatic int half(int slots);
    return (slots + 1) / 2;
  endfunction

  function automatic int most(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic int service_time(output bit reach_ok);
    int rcd = m_timing[0], rp = m_timing[1], ras = m_timing[2], rc = m_timing[3];
    int rrds = m_timing[4], rrdl = m_timing[5], faw = m_timing[6], ccdl = m_timing[7];
    int rtp = m_timing[8], rd2wr = m_timing[9], wr2rds = m_timing[10], wr2rdl = m_timing[11];
    int wr2pre = m_timing[12], rfcpb = m_timing[13], rfcab = m_timing[14], rrefd = m_timing[15];
    int refi = m_timing[19];
    // same-group limits count at least as their other-group partners, tCCDL at least as one clock
    int span = rcd + 3 * most(ccdl, 2);
    int precharge = half(most(rp, 6));
    // a REFpb of another bank can still come three clocks after the bank of the oldest urgent entry closes
    int act_wait = most(precharge, half(rrefd) + 3);
    int read_open = half(most(ras, span + rtp));
    int write_open = half(most(ras, span + wr2pre));
    int row_floor = most(half(rc), half(most(most(rrdl, rrds), faw)));
    int read_cycle = most(row_floor, read_open + act_wait);
    int write_cycle = most(row_floor, write_open + act_wait);
    int turn = half(most(most(wr2rdl, wr2rds), rd2wr));
    int pair = read_cycle + write_cycle + 2 * turn;
    int bank_free = most(half(rc), most(read_open, write_open) + precharge);
    // a window that an urgent chunk extends
    int extension = half(span) + EXTEND_SLACK;
    // a forced burst of up to eight banks, two requests each, with the waiting bank last, or the
    // all-bank fallback, whichever costs more, at every tick
    int burst = FALLBACK_BANKS * (REQUEST_GAP + most(REQUEST_GAP, half(rrefd) + PICK_LAG)) + half(rrefd) +
        half(rfcpb);
    int tick_cost = bank_free + most(burst, half(rfcab)) + WINDOW + extension;
    int base = QUEUE_DEPTH * most(pair, 2 * WINDOW + extension) + half(rfcab) + 1 + 2 * QUIESCE_CLOCKS;
    int interval = refi >> 3;
    int reach = most(half(most(ras, most(rtp, wr2pre))) + act_wait, half(rc)) + half(span);
    reach_ok = reach <= WINDOW_REACH;
    for (int ticks = 1; ticks <= 32; ticks++) begin
      if (base + tick_cost * ticks < interval * ticks) return base + tick_cost * ticks;
    end
    return -1;
  endfunction

  function automatic int expected_urgent();
    bit reach_ok;
    int service = service_time(reach_ok);
    if (service < 0 || service > m_age_cap) return m_age_cap / 2;
    return m_age_cap - service;
  endfunction

  function automatic bit age_bound_missing();
    bit reach_ok;
    int service = service_time(reach_ok);
    if (service < 0 || service > m_age_cap || !reach_ok) return 1;
    return m_interval != 0 && m_interval < service;
  endfunction

  // The error is raised in settled clocks only, and may or may not have been raised in a window.
  function automatic void model_age_bound();
    if (now < service_settle_at) begin
      if (m_ctrl[0] && !(m_error & AGE_BOUND_BIT)) age_bound_unknown = 1;
    end else if (m_ctrl[0] && age_bound_missing()) begin
      m_error |= AGE_BOUND_BIT;
      age_bound_unknown = 0;
    end
  endfunction

  // Configuration outputs follow the registers in every clock.
  function automatic void check_config();
    int unsigned urgent = expected_urgent();
    if (cfg_init_start !== m_ctrl[0]) fail("cfg_init_start differs from CTRL.INIT_START");
    if (cfg_sr_req !== m_ctrl[1]) fail("cfg_sr_req differs from CTRL.SR_REQ");
    if (cfg_row_policy !== m_ctrl[3:2]) fail("cfg_row_policy differs from CTRL.ROW_POLICY");
    for (int n = 0; n < 19; n++) begin
      if (cfg_timing[n] !== m_timing[n][RSD_TIMER_W-1:0])
        fail($sformatf("timing output %0d is %0d, register holds %0d", n, cfg_timing[n], m_timing[n]));
    end
    if (cfg_t_refi !== m_timing[19][RSD_REFI_W-1:0]) fail("cfg_t_refi differs from its register");
    for (int n = 0; n < 5; n++) begin
      if (cfg_mask[n] !== m_mask[n][ROW_W-1:0]) fail($sformatf("mask output %0d differs", n));
    end
    if ({cfg_temp_hyst, cfg_temp_4x, cfg_temp_2x} !== m_temp[19:0]) fail("temperature outputs differ from TEMP");
    if (cfg_sr_idle !== m_sr_idle[15:0]) fail("cfg_sr_idle differs from SR_IDLE");
    if (int'(cfg_wr_high) != queue_limit(m_watermark & 'h3f)) fail("cfg_wr_high differs from WATERMARK");
    if (int'(cfg_wr_low) != queue_limit((m_watermark >> 8) & 'h3f)) fail("cfg_wr_low differs from WATERMARK");
    if (cfg_age_cap !== m_age_cap[RSD_AGE_W-1:0]) fail("cfg_age_cap differs from AGE_CAP");
    if (now >= service_settle_at && cfg_urgent_age !== urgent[RSD_AGE_W-1:0])
      fail($sformatf("cfg_urgent_age %0d, expected %0d", cfg_urgent_age, urgent));
    if (int'(cfg_rmw_reserve) != queue_limit(m_rmw_reserve))
      fail($sformatf("cfg_rmw_reserve %0d, RMW_RESERVE holds %0d", cfg_rmw_reserve, m_rmw_reserve));
    if (cfg_update_interval !== m_interval[23:0]) fail("cfg_update_interval differs");
    if (cfg_idle_close !== m_idle_close[RSD_TIMER_W-1:0]) fail("cfg_idle_close differs from IDLE_CLOSE");
    if (cfg_table_len !== m_init_len[5:0]) fail("cfg_table_len differs from INIT_LEN");
    if (!(age_bound_unknown && (m_error_enable & AGE_BOUND_BIT)) && irq !== |(m_error & m_error_enable))
      fail($sformatf("irq %0d, ERROR %h, ERROR_ENABLE %h", irq, m_error, m_error_enable));
  endfunction

  // APB MASTER
  // Transfers are queued by the test tasks and driven by the clock process. A transfer may start
  // while the block is in reset, and then waits for PREADY.
  typedef struct {
    bit write;
    int addr;
    int unsigned data;
    int strb;
  } transfer_t;

  transfer_t apb_queue[$];
  int unsigned apb_rdata[int];
  bit apb_err[int];
  int apb_issued;
  int apb_done;
  int apb_phase;  // 0 idle, 1 setup, 2 access
  transfer_t apb_cur;
  int apb_gap_pct;  // chance of an idle clock between transfers
  longint ready_since;  // first clock with PREADY after the last reset
  int apb_accesses;
  int apb_errors_seen;
  int apb_wait_states;

  task automatic apb_write(int addr, int unsigned data, int strb, output bit err);
    int id = apb_issued++;
    transfer_t t;
    t.write = 1;
    t.addr = addr;
    t.data = data;
    t.strb = strb;
    apb_queue.push_back(t);
    while (apb_done <= id) @(negedge clk);
    err = apb_err[id];
  endtask

  task automatic apb_read(int addr, output int unsigned data, output bit err);
    int id = apb_issued++;
    transfer_t t;
    t.write = 0;
    t.addr = addr;
    t.data = rnd();
    t.strb = 0;
    apb_queue.push_back(t);
    while (apb_done <= id) @(negedge clk);
    data = apb_rdata[id];
    err = apb_err[id];
  endtask

  // write and expect no error
  task automatic wr(int addr, int unsigned data, int strb = 15);
    bit err;
    apb_write(addr, data, strb, err);
  endtask

  task automatic rd(int addr, output int unsigned data);
    bit err;
    apb_read(addr, data, err);
  endtask

  // The transfer that completes in the clock that ends is checked against the model.
  function automatic void apb_complete();
    int unsigned known;
    int unsigned expect_data;
    bit expect_err = expected_error(apb_cur.write, apb_cur.addr, apb_cur.data, apb_cur.strb);
    string what = $sformatf("%s of 0x%03h", apb_cur.write ? "write" : "read", apb_cur.addr);
    apb_accesses++;
    if (s_apb_pslverr !== expect_err)
      fail($sformatf("%s ended with PSLVERR %b, expected %b", what, s_apb_pslverr, expect_err));
    if (expect_err) apb_errors_seen++;
    if (!apb_cur.write && !expect_err) begin
      expect_data = model_read(apb_cur.addr, known);
      if ((s_apb_prdata & known) !== (expect_data & known))
        fail($sformatf("%s returned 0x%08h, expected 0x%08h (bits 0x%08h checked)", what, s_apb_prdata,
                       expect_data & known, known));
    end
    if (apb_cur.write && !expect_err) model_write(apb_cur.addr, apb_cur.data, apb_cur.strb);
    apb_rdata[apb_done] = s_apb_prdata;
    apb_err[apb_done] = s_apb_pslverr;
    apb_done++;
  endfunction

  logic next_psel;
  logic next_penable;
  logic next_pwrite;
  logic [RSD_APB_ADDR_W-1:0] next_paddr;
  logic [31:0] next_pwdata;
  logic [3:0] next_pstrb;

  function automatic void apb_step();
    if (apb_phase == 2) begin
      if (s_apb_pready) begin
        apb_complete();
        apb_phase = 0;
      end else begin
        apb_wait_states++;
        if (rst_n && now - ready_since > 1 && ready_since >= 0)
          fail("PREADY low in an access phase out of reset");
      end
    end else if (apb_phase == 1) begin
      apb_phase = 2;
    end
    if (apb_phase == 0 && apb_queue.size() > 0 && !chance(apb_gap_pct)) begin
      apb_cur = apb_queue.pop_front();
      apb_phase = 1;
    end
    next_psel = apb_phase != 0;
    next_penable = apb_phase == 2;
    if (apb_phase != 0) begin
      next_pwrite = apb_cur.write;
      next_paddr = RSD_APB_ADDR_W'(apb_cur.addr);
      next_pwdata = apb_cur.data;
      next_pstrb = 4'(apb_cur.strb);
    end else begin
      // Address and data are free between transfers.
      next_pwrite = 1'(rnd());
      next_paddr = RSD_APB_ADDR_W'(rnd());
      next_pwdata = rnd();
      next_pstrb = 4'(rnd());
    end
  endfunction

  // PSEUDO-CHANNEL AND PHY MODELS
  int event_pct;  // density of activity events
  int error_pct;  // chance per clock of an error event, in tenths of a percent
  bit skew_acks;  // the two pseudo-channels take init commands at different times
  int forced_pct;  // chance per clock of a bank reaching the forced level, in tenths of a percent
  int phy_update_pct;  // chance per clock of a PHY update, in tenths of a percent
  int hold_min;
  int hold_max;
  int ctrl_ack_min;
  int ctrl_ack_max;
  longint init_complete_at;

  // Each pseudo-channel takes an init command when it is legal, as rsd_sched does.
  longint pc_mrs[NPC];
  longint pc_prea[NPC];
  longint pc_refab[NPC];
  int pc_busy_left[NPC];
  int pc_cap_cmd[NPC];
  int pc_cap_mr[NPC];
  int pc_cap_value[NPC];
  int quiet_left[NPC];
  bit quiet_q[NPC];
  bit forced_q[NPC];
  int forced_left[NPC];
  logic [NPC-1:0] next_ack;
  int pc_delay[NPC];  // clocks each PC holds every init request before it may take it
  longint valid_since[NPC];
  bit valid_q[NPC];

  function automatic bit pc_legal(int p, int cmd, longint t);
    bit timers = t - pc_mrs[p] >= MRD_CLOCKS && t - pc_refab[p] >= REFAB_CLOCKS;
    case (cmd)
      RSD_CMD_MRS: return timers && t - pc_prea[p] >= RP_CLOCKS;
      RSD_CMD_PREA: return timers;
      RSD_CMD_REFAB: return timers && t - pc_prea[p] >= RP_CLOCKS;
      default: return 0;
    endcase
  endfunction

  // INITIALIZATION MODEL
  int seq_cmd[$];
  int seq_mr[$];
  int seq_value[$];
  int unsigned seq_known[$];
  int seq_wait[$];  // clocks of the wait entries before the command
  int tail_wait;
  bit seq_built;
  int seq_index;
  bit seq_taken[NPC];
  bit seq_valid_seen[NPC];
  longint seq_ref;  // reference clock of the specification: the previous command, or the start
  longint start_time;
  longint init_start_time;  // the clock after the write that set INIT_START
  longint init_write_clock;  // the clock that completed the write setting INIT_START
  int skew_cases;  // entries that the two pseudo-channels issued in different clocks
  longint seq_issue[NPC];
  longint ready_time;
  bit model_ready;
  int commands_done;

  function automatic void build_sequence();
    int acc_wait = 0;
    int len = (m_init_len > 32) ? 32 : int'(m_init_len);
    seq_cmd.delete();
    seq_mr.delete();
    seq_value.delete();
    seq_known.delete();
    seq_wait.delete();
    for (int n = 0; n < len; n++) begin
      int unsigned entry = m_table[n];
      int kind = int'(entry >> 30);
      if (kind == KIND_WAIT) begin
        // A wait of N clocks adds exactly N, and a wait of zero acts as one clock.
        acc_wait += (entry & 'hff_ffff) == 0 ? 1 : int'(entry & 'hff_ffff);
      end else begin
        seq_cmd.push_back(kind == KIND_MRS ? RSD_CMD_MRS : kind == KIND_PREA ? RSD_CMD_PREA : RSD_CMD_REFAB);
        seq_mr.push_back(int'((entry >> 8) & 'hf));
        seq_value.push_back(int'(entry & 'hff));
        seq_known.push_back(m_table_known[n]);
        seq_wait.push_back(acc_wait);
        acc_wait = 0;
      end
    end
    tail_wait = acc_wait;
    seq_built = 1;
    seq_index = 0;
    for (int p = 0; p < NPC; p++) begin
      seq_taken[p] = 0;
      seq_valid_seen[p] = 0;
    end
  endfunction

  function automatic string cmd_text(int cmd, int mr, int value);
    case (cmd)
      RSD_CMD_MRS: return $sformatf("MRS MR%0d 0x%02h", mr, value);
      RSD_CMD_PREA: return "PREA";
      RSD_CMD_REFAB: return "REFab";
      default: return $sformatf("command %0d", cmd);
    endcase
  endfunction

  function automatic bit seq_match(int cmd, int mr, int value);
    if (cmd != seq_cmd[seq_index]) return 0;
    if (cmd != RSD_CMD_MRS) return 1;
    if (((seq_known[seq_index] >> 8) & 'hf) == 'hf && mr != seq_mr[seq_index]) return 0;
    if ((seq_known[seq_index] & 'hff) == 'hff && value != seq_value[seq_index]) return 0;
    return 1;
  endfunction

  // CHECKS OF THE INITIALIZATION SEQUENCE
  // The request to each pseudo-channel rises exactly 2 clocks plus the waits after the reference clock,
  // which puts the command on the port 3 clocks plus the waits after it when the PC can take it at once.
  function automatic void check_init();
    bit started = m_ctrl[0] && phy_init_complete;
    bit busy_expected;
    if (!m_ctrl[0] || !seq_built) begin
      if (init_req_valid != '0) fail("init request before the table starts");
      if (init_ready) fail("READY before INIT_START");
    end
    if (!model_ready && !init_ready) begin
      if (!init_stop) fail("channel not stopped before READY");
      if (init_ref_enable) fail("refresh enabled before READY");
      if (phy_update_ack) fail("PHY update acknowledged before READY");
      if (ctrl_update_req) fail("controller update requested before READY");
    end
    if (m_ctrl[0] && init_start_time < 0) init_start_time = now;
    busy_expected = init_write_clock >= 0 && now >= init_write_clock + 2 && !init_ready;
    if (init_busy !== busy_expected)
      fail($sformatf("INIT_BUSY %b, expected %b (INIT_START written in clock %0d)", init_busy, busy_expected,
                     init_write_clock));
    if (!seq_built) return;
    if (!phy_init_complete && init_req_valid != '0) fail("init request before phy_init_complete");

    for (int p = 0; p < NPC; p++) begin
      if (init_req_valid[p] && pc_init_ack[p])
        fail($sformatf("init request to PC%0d in the clock it issues the entry", p));
      if (!init_req_valid[p]) begin
        if (seq_valid_seen[p] && !seq_taken[p] && !pc_init_ack[p])
          fail($sformatf("init request to PC%0d dropped before the PC issued the entry", p));
        continue;
      end
      if (model_ready || seq_index >= seq_cmd.size()) begin
        fail($sformatf("init request to PC%0d after the last table entry", p));
        continue;
      end
      if (seq_taken[p]) fail($sformatf("init request to PC%0d after it issued table command %0d", p, seq_index));
      if (!seq_match(int'(init_req_cmd), int'(init_req_mr), int'(init_req_value)))
        fail($sformatf("init request %s, table entry is %s", cmd_text(init_req_cmd, init_req_mr, init_req_value),
                       cmd_text(seq_cmd[seq_index], seq_mr[seq_index], seq_value[seq_index])));
      if (!seq_valid_seen[p]) begin
        seq_valid_seen[p] = 1;
        if (now - seq_ref != seq_wait[seq_index] + 2)
          fail($sformatf("%s requested from PC%0d %0d clocks after the reference clock, expected %0d",
                         cmd_text(seq_cmd[seq_index], seq_mr[seq_index], seq_value[seq_index]), p, now - seq_ref,
                         seq_wait[seq_index] + 2));
      end
    end

    // commands that the pseudo-channels put on the port in this clock
    for (int p = 0; p < NPC; p++) begin
      if (!pc_init_ack[p]) continue;
      if (seq_index >= seq_cmd.size()) begin
        fail($sformatf("PC%0d issued %s after the table", p, cmd_text(pc_cap_cmd[p], pc_cap_mr[p], pc_cap_value[p])));
      end else if (seq_taken[p]) begin
        fail($sformatf("PC%0d issued table command %0d (%s) twice", p, seq_index,
                       cmd_text(pc_cap_cmd[p], pc_cap_mr[p], pc_cap_value[p])));
      end else if (!seq_match(pc_cap_cmd[p], pc_cap_mr[p], pc_cap_value[p])) begin
        fail($sformatf("PC%0d issued %s, table entry is %s", p, cmd_text(pc_cap_cmd[p], pc_cap_mr[p],
                       pc_cap_value[p]), cmd_text(seq_cmd[seq_index], seq_mr[seq_index], seq_value[seq_index])));
      end else begin
        seq_taken[p] = 1;
        seq_issue[p] = now;
      end
    end
    if (seq_index < seq_cmd.size() && seq_taken[0] && seq_taken[1]) begin
      if (seq_issue[0] != seq_issue[1]) skew_cases++;
      seq_index++;
      commands_done++;
      seq_ref = now;
      for (int p = 0; p < NPC; p++) begin
        seq_taken[p] = 0;
        seq_valid_seen[p] = 0;
      end
    end

    if (!model_ready && init_ready) begin
      if (seq_index < seq_cmd.size()) fail($sformatf("READY after %0d of %0d table commands", seq_index, seq_cmd.size()));
      else if (now - seq_ref != tail_wait + 2)
        fail($sformatf("READY %0d clocks after the reference clock, expected %0d", now - seq_ref, tail_wait + 2));
      model_ready = 1;
      ready_time = now;
      ctrl_ref = now;
    end else if (model_ready && !init_ready) begin
      fail("READY dropped");
    end else if (!model_ready && seq_index >= seq_cmd.size() && started && now - seq_ref > tail_wait + 2) begin
      fail("no READY after the last table entry");
      model_ready = 1;
    end
  endfunction

  // UPDATE MODEL AND CHECKS
  localparam int UPD_IDLE = 0;
  localparam int UPD_WAIT_ACK = 1;
  localparam int UPD_HOLD = 2;
  localparam int UPD_RELEASED = 3;
  int phy_state;
  int phy_hold_left;
  longint phy_req_time;
  longint phy_ack_time;
  longint phy_req_drop;
  longint phy_ack_fall;
  longint hold_time;  // rise of phy_update_ack or ctrl_update_req
  longint hold_fall;
  longint forced_clear_time;
  longint last_forced_low;
  bit update_err_seen;
  int ctrl_ack_left;
  longint ctrl_ref;  // READY or the end of the last controller update
  longint ctrl_req_time;
  longint ctrl_ack_time;
  longint ctrl_end;
  longint upd_activity;  // last clock with any update signal
  bit check_interval_bound;
  int n_phy_updates;
  int n_long_updates;
  int n_ctrl_updates;
  int n_forced_waits;
  int n_ctrl_forced;  // controller quiesces in which a bank turned forced
  int n_phy_in_quiesce;  // PHY requests raised in a controller quiesce
  int n_phy_in_hold;  // PHY requests raised while ctrl_update_req was set
  int n_forced_only;  // clocks in which only forced refresh may go out
  longint ctrl_start_time;  // first clock of the last controller quiesce
  bit ctrl_forced_seen;
  bit in_update_q;
  bit update_req_q;
  bit forced_q_any;
  bit ack_q;
  bit ctrl_q;
  bit stop_q;
  bit enable_q;

  function automatic void check_updates();
    bit quiet_all = pc_quiet == '1;
    bit forced_any = |ref_forced_any;
    if (phy_update_req || phy_update_ack || ctrl_update_req || ctrl_update_ack) upd_activity = now;

    // PHY-initiated update
    if (phy_update_ack && !ack_q) begin
      longint from = phy_req_time;
      longint bound = ACK_BOUND;
      n_phy_updates++;
      phy_ack_time = now;
      // A PHY request waits for the whole of a controller update it meets.
      if (ctrl_start_time > ctrl_req_time) fail("phy_update_ack raised inside a controller update");
      if (phy_req_time > ctrl_req_time && phy_req_time <= ctrl_end) n_phy_in_hold++;
      if (!phy_update_req) fail("phy_update_ack without a request");
      if (!stop_q || enable_q) fail("phy_update_ack raised while commands could still be issued");
      if (!quiet_all) fail("phy_update_ack raised before the pseudo-channels were quiet");
      if (now - last_forced_low > 6) fail("phy_update_ack raised with a forced refresh still due");
      if (ready_time > from) from = ready_time;
      if (ctrl_end > from) from = ctrl_end;
      if (forced_clear_time > from) begin
        bound += int'(forced_clear_time - from);
        n_forced_waits++;
      end
      if (now - from > bound)
        fail($sformatf("phy_update_ack %0d clocks after the request, the bound is %0d", now - from, bound));
    end
    if (phy_update_ack) begin
      if (!init_stop || init_ref_enable) fail("commands allowed while phy_update_ack is set");
      if (!phy_update_req && now - phy_req_drop >= 1 && phy_req_drop > phy_ack_time)
        if (now - phy_req_drop >= 2 || !ack_q) fail("phy_update_ack held after the request dropped");
    end
    if (!phy_update_ack && ack_q) phy_ack_fall = now;

    // An ack, or a controller request, held for more than 400 clocks is an update held longer than 1 us.
    if ((phy_update_ack && !ack_q) || (ctrl_update_req && !ctrl_q)) begin
      hold_time = now;
      update_err_seen = 0;
    end
    if ((phy_update_ack || ctrl_update_req) && now - hold_time >= HOLD_LIMIT + 4 && !update_err_seen)
      fail("no update error for an update held past 1 us");
    if (init_update_err) begin
      longint held = now - hold_time;
      n_long_updates++;
      if (held <= HOLD_LIMIT || held > HOLD_LIMIT + 3 || update_err_seen)
        fail($sformatf("update error %0d clocks after the hold began", held));
      else if (hold_fall > hold_time && hold_fall - hold_time <= HOLD_LIMIT)
        fail($sformatf("update error for a hold of %0d clocks", hold_fall - hold_time));
      update_err_seen = 1;
    end
    if ((!phy_update_ack && ack_q) || (!ctrl_update_req && ctrl_q)) hold_fall = now;
    if (!phy_update_ack && !ctrl_update_req && hold_fall > hold_time && hold_fall - hold_time > HOLD_LIMIT &&
        now - hold_fall == 3 && !update_err_seen)
      fail($sformatf("no update error for a hold of %0d clocks", hold_fall - hold_time));

    if (phy_update_req && !phy_update_ack && model_ready && now - phy_req_time >= 3 && now - ready_time >= 3 &&
        ctrl_end < now - 3 && !init_stop)
      fail("channel not stopped for a PHY update request");
    // A PHY request can wait behind the drain of a controller update, which stops refresh with a
    // forced refresh still due.
    if (phy_update_req && !phy_update_ack && now - phy_req_time > 6 && now - last_forced_low > 6 &&
        !init_ref_enable && model_ready && !ctrl_update_req && ctrl_end < now - 6 &&
        !(init_in_update && ctrl_start_time > ctrl_req_time))
      fail("refresh disabled while a forced refresh is due before the update ack");

    // controller-initiated update
    // Its quiesce starts only in a clock after one with no forced refresh due, and it waits for the
    // drain alone, so a bank that turns forced meanwhile never stretches it past the 96 clocks.
    if (init_in_update && !in_update_q && !update_req_q) begin
      ctrl_start_time = now;
      ctrl_forced_seen = 0;
      if (forced_q_any) fail("controller update started with a forced refresh due");
    end
    if (init_in_update && !ctrl_update_req && !ctrl_q && forced_any && ctrl_start_time > ctrl_req_time)
      ctrl_forced_seen = 1;
    if (ctrl_update_req && !ctrl_q && ctrl_start_time > ctrl_req_time) begin
      if (now - ctrl_start_time > QUIESCE_CLOCKS)
        fail($sformatf("ctrl_update_req %0d clocks after the quiesce started", now - ctrl_start_time));
      if (ctrl_forced_seen) n_ctrl_forced++;
    end
    if (ctrl_update_req && !ctrl_q) begin
      longint interval = (kept_interval >= 0) ? kept_interval : longint'(m_interval);
      n_ctrl_updates++;
      ctrl_req_time = now;
      if (interval == 0) fail("controller update with UPDATE_INTERVAL zero");
      if (now - ctrl_ref < interval)
        fail($sformatf("controller update %0d clocks after the last, the interval is %0d", now - ctrl_ref, interval));
      if (check_interval_bound && now - ctrl_ref > interval + 60)
        fail($sformatf("controller update %0d clocks after the last, the interval is %0d", now - ctrl_ref, interval));
      if (!stop_q || enable_q) fail("ctrl_update_req raised while commands could still be issued");
      if (!quiet_all) fail("ctrl_update_req raised before the pseudo-channels were quiet");
      if (phy_update_ack) fail("controller update during a PHY update");
      if (phy_update_req && phy_req_time > ctrl_start_time) n_phy_in_quiesce++;
    end
    if (ctrl_update_req) begin
      if (!init_stop || init_ref_enable) fail("commands allowed while ctrl_update_req is set");
      if (ctrl_ack_time >= 0 && ctrl_ack_time < now - 2 && ctrl_ack_time > ctrl_req_time)
        fail("ctrl_update_req held after the ack");
    end
    if (!ctrl_update_req && ctrl_q) ctrl_end = now;
    if (!ctrl_update_req && ctrl_q) ctrl_ref = now;
    if ((!ctrl_update_req && ctrl_q) || (!init_in_update && now > kept_since + 4)) kept_interval = -1;

    // Only forced refresh from the clock after a PHY request is first seen, and through every
    // update, to its end.
    if (model_ready) begin
      if ((update_req_q || init_in_update) && !init_ref_forced)
        fail($sformatf("unforced refresh allowed with %s", update_req_q ? "a PHY request seen" : "an update under way"));
      if (!update_req_q && !init_in_update && init_ref_forced)
        fail("only forced refresh allowed outside an update");
      if (init_ref_forced && init_ref_enable) n_forced_only++;
    end

    // status of the update and the channel stop
    if ((phy_update_ack || ctrl_update_req) && !init_in_update) fail("IN_UPDATE low during an update");
    if (model_ready && now - upd_activity > 4 && !interval_due() && init_in_update)
      fail("IN_UPDATE high with no update under way");
    if (model_ready && !init_in_update && (init_stop || !init_ref_enable))
      fail("channel stopped outside an update");

    if (!forced_any) last_forced_low = now;
    in_update_q = init_in_update;
    update_req_q = phy_update_req;
    forced_q_any = forced_any;
    ack_q = phy_update_ack;
    ctrl_q = ctrl_update_req;
    stop_q = init_stop;
    enable_q = init_ref_enable;
  endfunction


  function automatic bit interval_due();
    if (kept_interval > 0 && now - ctrl_ref >= kept_interval - 2) return 1;
    return m_interval != 0 && now - ctrl_ref >= longint'(m_interval) - 2;
  endfunction

  // ACTIVITY AND ERROR EVENTS
  bit quiet_stats;  // no activity event in the next clock
  bit quiet_errors;  // no error event in the next clock

  function automatic int ones(int unsigned value);
    int n = 0;
    for (int k = 0; k < 32; k++) n += value[k];
    return n;
  endfunction

  // Counters and sticky errors take the events of the clock that ends.
  function automatic void count_events();
    bit [3:0] event_bits;
    if (counter_clear_now) begin
      for (int p = 0; p < NPC; p++) for (int n = 0; n < NUM_COUNTERS; n++) m_counter[p][n] = 0;
      counter_clear_now = 0;
    end else begin
      for (int p = 0; p < NPC; p++) begin
        int cmd = int'(phy_row_cmd[p*RSD_ROW_CMD_W+:RSD_ROW_CMD_W]);
        int unsigned add[NUM_COUNTERS];
        foreach (add[n]) add[n] = 0;
        for (int s = 0; s < RSD_NUM_SLOTS; s++) begin
          int port = p * RSD_NUM_SLOTS + s;
          if (phy_col_valid[port] && !phy_col_write[port]) add[0]++;
          if (phy_col_valid[port] && phy_col_write[port]) add[1]++;
          if (phy_col_valid[port]) add[11]++;
          add[6] += pc_stat_row_hit[port];
        end
        if (phy_row_valid[p]) begin
          if (cmd == RSD_CMD_ACT) add[2]++;
          if (cmd == RSD_CMD_PRE || cmd == RSD_CMD_PREA) add[3]++;
          if (cmd == RSD_CMD_REFPB) add[4]++;
          if (cmd == RSD_CMD_REFAB) add[5]++;
        end
        add[7] = ones(32'(pc_stat_forward[p*2*RSD_CHUNK_COLS+:2*RSD_CHUNK_COLS]));
        add[8] = pc_stat_merge[p];
        add[9] = pc_stat_rmw[p];
        add[10] = pc_stat_turnaround[p];
        for (int n = 0; n < NUM_COUNTERS; n++) m_counter[p][n] += add[n];
      end
    end
    event_bits = {init_update_err, |pc_age_err, |pc_debt_err, axi_decerr};
    m_error |= 32'(event_bits);
    model_age_bound();
    if (axi_decerr) m_decode_addr = axi_decerr_addr;
  endfunction

  logic [NPC-1:0] next_row_valid;
  logic [NPC*RSD_ROW_CMD_W-1:0] next_row_cmd;
  logic [NPORT-1:0] next_col_valid;
  logic [NPORT-1:0] next_col_write;
  logic [NPC*RSD_NUM_SLOTS-1:0] next_row_hit;
  logic [NPC*2*RSD_CHUNK_COLS-1:0] next_forward;
  logic [NPC-1:0] next_merge;
  logic [NPC-1:0] next_rmw;
  logic [NPC-1:0] next_turnaround;
  logic next_decerr;
  logic [31:0] next_decerr_addr;
  logic [NPC-1:0] next_debt_err;
  logic [NPC-1:0] next_age_err;

  function automatic void make_events();
    next_row_valid = '0;
    next_row_cmd = NPC*RSD_ROW_CMD_W'(rnd());
    next_col_valid = '0;
    next_col_write = NPORT'(rnd());
    next_row_hit = '0;
    next_forward = '0;
    next_merge = '0;
    next_rmw = '0;
    next_turnaround = '0;
    if (!quiet_stats) begin
      for (int p = 0; p < NPC; p++) next_row_valid[p] = chance(event_pct);
      for (int k = 0; k < NPORT; k++) begin
        next_col_valid[k] = chance(event_pct);
        next_row_hit[k] = next_col_valid[k] && chance(50);
      end
      for (int k = 0; k < NPC * 2 * RSD_CHUNK_COLS; k++) next_forward[k] = chance(event_pct / 4);
      for (int p = 0; p < NPC; p++) begin
        next_merge[p] = chance(event_pct / 2);
        next_rmw[p] = chance(event_pct / 2);
        next_turnaround[p] = chance(event_pct / 2);
      end
    end
    next_decerr = 0;
    next_debt_err = '0;
    next_age_err = '0;
    if (!quiet_errors && int'(rnd() % 1000) < error_pct) begin
      case (rnd() % 3)
        0: begin
          next_decerr = 1;
          next_decerr_addr = rnd();
        end
        1: next_debt_err[rnd()%NPC] = 1;
        default: next_age_err[rnd()%NPC] = 1;
      endcase
    end
  endfunction

  // PSEUDO-CHANNELS, PHY AND CONTROLLER UPDATE ACK
  logic next_update_req;
  logic next_ctrl_ack;
  logic [NPC-1:0] next_quiet;
  logic [NPC-1:0] next_forced;

  function automatic void pc_step();
    for (int p = 0; p < NPC; p++) begin
      next_ack[p] = 0;
      if (pc_busy_left[p] > 0) pc_busy_left[p]--;
      if (init_req_valid[p] && !valid_q[p]) valid_since[p] = now;
      valid_q[p] = init_req_valid[p];
      // As rsd_sched does, a PC does not take a request in the clock of its own ack.
      if (init_req_valid[p] && !pc_init_ack[p] && pc_legal(p, int'(init_req_cmd), now + 1) &&
          pc_busy_left[p] == 0 && now - valid_since[p] >= pc_delay[p]) begin
        next_ack[p] = 1;
        pc_cap_cmd[p] = int'(init_req_cmd);
        pc_cap_mr[p] = int'(init_req_mr);
        pc_cap_value[p] = int'(init_req_value);
        case (int'(init_req_cmd))
          RSD_CMD_MRS: pc_mrs[p] = now + 1;
          RSD_CMD_PREA: pc_prea[p] = now + 1;
          default: pc_refab[p] = now + 1;
        endcase
        if (skew_acks) pc_busy_left[p] = pick(0, 12);
      end

      // quiet a bounded time after the stop, busy at random otherwise
      if (init_stop) begin
        if (quiet_left[p] > 0) quiet_left[p]--;
        quiet_q[p] = quiet_left[p] == 0;
      end else begin
        quiet_q[p] = chance(60);
        quiet_left[p] = pick(0, 30);
      end

      // a forced refresh clears once refresh may go out for long enough
      if (!forced_q[p] && int'(rnd() % 1000) < forced_pct) begin
        forced_q[p] = 1;
        forced_left[p] = pick(5, REFAB_CLOCKS);
      end else if (forced_q[p] && init_ref_enable) begin
        forced_left[p]--;
        if (forced_left[p] <= 0) begin
          forced_q[p] = 0;
          forced_clear_time = now + 1;
        end
      end
      next_quiet[p] = quiet_q[p];
      next_forced[p] = forced_q[p];
    end

    // PHY update requests, also before READY
    next_update_req = phy_update_req;
    case (phy_state)
      UPD_IDLE: begin
        if (int'(rnd() % 1000) < phy_update_pct) begin
          next_update_req = 1;
          phy_req_time = now + 1;
          phy_state = UPD_WAIT_ACK;
        end
      end
      UPD_WAIT_ACK: begin
        if (phy_update_ack) begin
          phy_state = UPD_HOLD;
          phy_hold_left = pick(hold_min, hold_max);
        end
      end
      UPD_HOLD: begin
        phy_hold_left--;
        if (phy_hold_left <= 0) begin
          next_update_req = 0;
          phy_req_drop = now + 1;
          phy_state = UPD_RELEASED;
        end
      end
      default: if (!phy_update_ack) phy_state = UPD_IDLE;
    endcase

    next_ctrl_ack = 0;
    if (ctrl_update_req) begin
      if (ctrl_ack_left > 0) ctrl_ack_left--;
      else begin
        next_ctrl_ack = 1;
        if (!ctrl_update_ack) ctrl_ack_time = now + 1;
      end
    end else begin
      ctrl_ack_left = pick(ctrl_ack_min, ctrl_ack_max);
    end
  endfunction

  // CLOCK PROCESS
  function automatic void drive_inputs();
    s_apb_psel <= next_psel;
    s_apb_penable <= next_penable;
    s_apb_pwrite <= next_pwrite;
    s_apb_paddr <= next_paddr;
    s_apb_pwdata <= next_pwdata;
    s_apb_pstrb <= next_pstrb;
    phy_row_valid <= next_row_valid;
    phy_row_cmd <= next_row_cmd;
    phy_col_valid <= next_col_valid;
    phy_col_write <= next_col_write;
    pc_stat_row_hit <= next_row_hit;
    pc_stat_forward <= next_forward;
    pc_stat_merge <= next_merge;
    pc_stat_rmw <= next_rmw;
    pc_stat_turnaround <= next_turnaround;
    axi_decerr <= next_decerr;
    axi_decerr_addr <= next_decerr_addr;
    pc_debt_err <= next_debt_err;
    pc_age_err <= next_age_err;
    pc_init_ack <= next_ack;
    pc_quiet <= next_quiet;
    ref_forced_any <= next_forced;
    phy_update_req <= next_update_req;
    ctrl_update_ack <= next_ctrl_ack;
    phy_init_complete <= now + 1 >= init_complete_at;
    if (chance(1)) pc_in_sr <= NPC'(rnd());
    if (chance(1)) pc_rate <= (NPC * 2)'(rnd());
  endfunction

  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      if (s_apb_pready && ready_since < 0) ready_since = now;
      check_config();
      check_init();
      check_updates();
      apb_step();
      count_events();
      if (!seq_built && m_ctrl[0] && init_write_clock >= 0 && now >= init_write_clock + 2 && phy_init_complete) begin
        build_sequence();
        start_time = now;
        seq_ref = now;
      end
      pc_step();
    end else begin
      if (s_apb_pready) fail("PREADY high in reset");
      apb_step();
      next_ack = '0;
    end
    // no activity or error event in the access clock of a counter clear or an error clear
    quiet_stats = apb_phase == 2 && apb_cur.write && apb_cur.addr == R_CTRL;
    quiet_errors = apb_phase == 2 && apb_cur.write && apb_cur.addr == R_ERROR;
    make_events();
    drive_inputs();
  end

  // RESET
  task automatic do_reset(int length, bit let_go = 1);
    @(negedge clk);
    rst_n = 0;
    model_registers_reset();
    seq_built = 0;
    model_ready = 0;
    start_time = -1;
    init_start_time = -1;
    init_write_clock = -1;
    ready_time = 64'h100_0000_0000;
    ready_since = -1;
    counter_clear_now = 0;
    phy_state = UPD_IDLE;
    forced_clear_time = -1;
    last_forced_low = now;
    ctrl_start_time = -1;
    ctrl_forced_seen = 0;
    in_update_q = 0;
    update_req_q = 0;
    forced_q_any = 0;
    ctrl_ref = 64'h100_0000_0000;
    ctrl_end = -1;
    ctrl_ack_time = -1;
    phy_ack_time = 64'h100_0000_0000;
    phy_req_drop = -1;
    phy_ack_fall = -1;
    hold_time = 64'h100_0000_0000;
    hold_fall = -1;
    upd_activity = now;
    ack_q = 0;
    ctrl_q = 0;
    stop_q = 1;
    enable_q = 0;
    for (int p = 0; p < NPC; p++) begin
      pc_mrs[p] = -1000;
      pc_prea[p] = -1000;
      pc_refab[p] = -1000;
      pc_busy_left[p] = 0;
      valid_q[p] = 0;
      valid_since[p] = 0;
      quiet_q[p] = 1;
      quiet_left[p] = 0;
      forced_q[p] = 0;
      next_quiet[p] = 1;
      next_forced[p] = 0;
    end
    next_update_req = 0;
    next_ctrl_ack = 0;
    next_ack = '0;
    repeat (length) @(negedge clk);
    if (let_go) rst_n = 1;
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_ready(int limit);
    for (int n = 0; n < limit && !model_ready; n++) @(negedge clk);
    if (!model_ready) fail($sformatf("no READY within %0d clocks", limit));
    else ctrl_ref = ready_time;
  endtask

  // Reads every register once, which also learns the table values the specification leaves open.
  task automatic read_all();
    int unsigned value;
    for (int offset = 0; offset < 'h280; offset += 4) begin
      if (reg_class(offset) != C_UNMAPPED) begin
        rd(offset, value);
        if (is_table(offset)) begin
          int n = (offset - R_TABLE) >> 2;
          m_table[n] = (m_table[n] & m_table_known[n]) | (value & ~m_table_known[n] & TABLE_FIELDS);
          m_table_known[n] = 'hffff_ffff;
        end
      end
    end
  endtask

  function automatic int unmapped_offset();
    int offset;
    do offset = int'(rnd() % 'h1000) & ~3; while (reg_class(offset) != C_UNMAPPED);
    return offset;
  endfunction

  function automatic int writable_offset();
    int offset;
    do offset = int'(rnd() % 'h280) & ~3;
    while (!(reg_class(offset) inside {C_RW, C_W1C, C_CTRL}));
    return offset;
  endfunction

  // Values within the range the pseudo-channel uses. The registers test writes whole words.
  function automatic int unsigned legal_value(int offset);
    if (offset == R_WATERMARK) return (pick(0, QUEUE_DEPTH) << 8) | pick(0, QUEUE_DEPTH);
    if (offset == R_RMW_RESERVE) return pick(0, QUEUE_DEPTH);
    return random_value(offset);
  endfunction

  // Strobes for a write. The error register is written with byte 0 selected, and the registers
  // test covers the other strobe patterns.
  function automatic int legal_strobe(int offset);
    return (offset == R_ERROR) ? 2 * pick(0, 7) + 1 : pick(0, 15);
  endfunction

  function automatic int unsigned random_value(int offset);
    case (rnd() % 4)
      0: return 0;
      1: return 'hffff_ffff;
      default: return rnd();
    endcase
  endfunction

  // TESTS
  task automatic defaults();
    apb_gap_pct = 30;
    event_pct = 20;
    error_pct = 0;
    skew_acks = 0;
    forced_pct = 0;
    phy_update_pct = 0;
    hold_min = 20;
    hold_max = 200;
    ctrl_ack_min = 0;
    ctrl_ack_max = 20;
    check_interval_bound = 0;
    init_complete_at = 0;
    pc_delay = '{0, 0};
  endtask

  // An access presented while the block is in reset completes once the block is out of reset.
  task automatic reset_with_access();
    transfer_t t;
    int waits;
    int gap = apb_gap_pct;
    apb_gap_pct = 0;
    do_reset(0, 0);
    t.write = 1;
    t.addr = R_SR_IDLE;
    t.data = 'h1234;
    t.strb = 'hf;
    apb_issued++;
    apb_queue.push_back(t);
    clocks(3);
    waits = apb_wait_states;
    rst_n = 1;
    while (apb_done < apb_issued) @(negedge clk);
    if (apb_wait_states == waits) fail("the access presented in reset saw no wait state");
    apb_gap_pct = gap;
  endtask

  task automatic start_init(int unsigned ctrl_bits);
    wr(R_CTRL, ctrl_bits | 1);
  endtask

  task automatic test_registers();
    bit err;
    int unsigned value;
    reset_with_access();
    read_all();

    // unmapped offsets and read-only registers
    for (int n = 0; n < 60; n++) begin
      int offset = unmapped_offset();
      apb_read(offset, value, err);
      apb_write(offset, rnd(), pick(0, 15), err);
    end
    foreach (m_timing[n]) apb_write(R_STATUS + 4 * (n % 3), rnd(), 15, err);
    for (int n = 0; n < 24; n++) apb_write(R_COUNTER + 'h40 * (n / 12) + 4 * (n % 12), rnd(), 15, err);

    // every writable register, with random strobes
    for (int n = 0; n < 400; n++) begin
      int offset = writable_offset();
      int unsigned data = random_value(offset);
      if (offset == R_CTRL) data &= ~1;
      apb_write(offset, data, chance(60) ? 15 : pick(0, 15), err);
      if (chance(50)) rd(offset, value);
    end
    apb_write(R_RMW_RESERVE, 0, 15, err);
    apb_write(R_RMW_RESERVE, 'h3f00, 15, err);
    apb_write(R_RMW_RESERVE, 0, 'he, err);
    apb_write(R_RMW_RESERVE, 1, 1, err);
    read_all();

    // sticky errors, cleared by writing ones in the selected bytes
    error_pct = 300;
    clocks(50);
    error_pct = 0;
    clocks(2);
    rd(R_ERROR, value);
    apb_write(R_ERROR, 'hf, 'he, err);
    rd(R_ERROR, value);
    apb_write(R_ERROR, 'h5, 'h1, err);
    rd(R_ERROR, value);
    apb_write(R_ERROR, 'hf, 'hf, err);
    rd(R_ERROR, value);

    // control bits
    wr(R_CTRL, 'h12);
    rd(R_CTRL, value);
    wr(R_CTRL, 'h04);
    rd(R_CTRL, value);

    // the lock from INIT_START
    init_complete_at = now + 1000000;
    start_init('h8);
    for (int n = 0; n < 300; n++) begin
      int offset = writable_offset();
      int unsigned data = random_value(offset);
      apb_write(offset, data, chance(70) ? 15 : pick(0, 15), err);
      if (chance(30)) rd(offset, value);
    end
    wr(R_CTRL, 'h0);
    read_all();
    if (apb_errors_seen < 100) fail($sformatf("only %0d accesses ended with PSLVERR", apb_errors_seen));
  endtask

  task automatic test_errors();
    bit err;
    int unsigned value;
    reset_with_access();
    error_pct = 20;
    for (int n = 0; n < 400; n++) begin
      case (rnd() % 5)
        0: wr(R_ERROR_ENABLE, rnd(), pick(0, 15));
        1: apb_write(R_ERROR, rnd(), legal_strobe(R_ERROR), err);
        2: rd(R_DECODE_ADDR, value);
        default: rd(R_ERROR, value);
      endcase
      clocks(pick(0, 30));
    end
  endtask

  task automatic test_counters();
    int unsigned value;
    reset_with_access();
    event_pct = 60;
    for (int n = 0; n < 600; n++) begin
      if (chance(5)) wr(R_CTRL, 'h18);
      else rd(R_COUNTER + 'h40 * pick(0, 1) + 4 * pick(0, NUM_COUNTERS - 1), value);
      if (chance(20)) clocks(pick(0, 50));
    end
  endtask

  task automatic test_init_default();
    reset_with_access();
    read_all();
    init_complete_at = now + pick(0, 300);
    start_init('h8);
    wait_ready(3000);
    if (commands_done != 10) fail($sformatf("%0d table commands ran, the default table has 10", commands_done));
    clocks(100);
  endtask

  function automatic int unsigned random_entry();
    case (rnd() % 10)
      0, 1, 2: return (KIND_WAIT << 30) | (rnd() % 41) | ((rnd() % 64) << 24);
      3: return (KIND_PREA << 30) | (rnd() & 'h3fff_ffff);
      4: return (KIND_REFAB << 30) | (rnd() & 'h3fff_ffff);
      default: return (KIND_MRS << 30) | (rnd() & 'h3fff_ffff);
    endcase
  endfunction

  task automatic test_init_table();
    for (int run = 0; run < 4; run++) begin
      int len;
      int expect_commands = 0;
      reset_with_access();
      skew_acks = run > 0;
      for (int n = 0; n < 32; n++) wr(R_TABLE + 4 * n, random_entry());
      case (run)
        0: len = 32;
        1: len = 0;
        2: len = pick(33, 63);
        default: len = pick(1, 31);
      endcase
      wr(R_INIT_LEN, len);
      read_all();
      for (int n = 0; n < ((len > 32) ? 32 : len); n++) if ((m_table[n] >> 30) != KIND_WAIT) expect_commands++;
      commands_done = 0;
      skew_cases = 0;
      init_complete_at = now + pick(0, 100);
      start_init(0);
      wait_ready(20000);
      if (commands_done != expect_commands)
        fail($sformatf("%0d table commands ran, expected %0d", commands_done, expect_commands));
      clocks(50);
    end
  endtask

  // The two pseudo-channels take every table command in different clocks, each exactly once, with
  // waits of zero to five clocks between commands so that the spacing is checked at small waits too.
  task automatic test_init_skew();
    int delays[3][2] = '{'{0, 5}, '{7, 0}, '{1, 0}};
    int unsigned entries[14] = '{
        KIND_PREA << 30, KIND_WAIT << 30, (KIND_MRS << 30) | 'h0a5, (KIND_WAIT << 30) | 1,
        (KIND_MRS << 30) | 'h15a, (KIND_WAIT << 30) | 2, (KIND_MRS << 30) | 'h233, (KIND_WAIT << 30) | 3,
        KIND_REFAB << 30, (KIND_WAIT << 30) | 5, KIND_WAIT << 30, (KIND_MRS << 30) | 'h3c3,
        (KIND_MRS << 30) | 'h4ff, (KIND_WAIT << 30) | 4
    };
    for (int run = 0; run < 3; run++) begin
      reset_with_access();
      pc_delay = '{delays[run][0], delays[run][1]};
      if (run > 0) begin
        foreach (entries[n]) wr(R_TABLE + 4 * n, entries[n]);
        wr(R_INIT_LEN, 14);
      end
      read_all();
      commands_done = 0;
      skew_cases = 0;
      init_complete_at = now + pick(0, 40);
      start_init('h8);
      wait_ready(5000);
      if (commands_done != ((run > 0) ? 7 : 10))
        fail($sformatf("%0d table commands ran in run %0d", commands_done, run));
      if (skew_cases != commands_done)
        fail($sformatf("%0d of %0d table commands were issued in different clocks, expected all", skew_cases,
                       commands_done));
      clocks(20);
    end
    pc_delay = '{0, 0};
  endtask

  // A byte lane whose strobe is clear changes nothing: bits keep their values, error bits stay set,
  // INIT_START, SR_REQ and COUNTER_CLEAR take no action, and table entries keep the lane.
  task automatic test_strobes();
    bit err;
    int unsigned value;
    int unsigned counts_before[NPC][NUM_COUNTERS];
    reset_with_access();
    read_all();
    wr(R_CTRL, 'h0a);  // SR_REQ and open page, so a lane-0 write would change them
    event_pct = 60;
    error_pct = 300;
    clocks(60);
    event_pct = 0;
    error_pct = 0;
    clocks(3);
    if (m_error == 0) fail("no error bit set before the strobe writes");
    for (int p = 0; p < NPC; p++)
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        rd(R_COUNTER + 'h40 * p + 4 * n, counts_before[p][n]);
      end

    // every writable register, ones and zeros in the lanes left out
    for (int offset = 0; offset < 'h280; offset += 4) begin
      int c = reg_class(offset);
      if (!(c inside {C_RW, C_W1C, C_CTRL})) continue;
      for (int strb = 0; strb < 16; strb++) begin
        // CTRL and ERROR keep lane 0 off, which holds every control and error bit
        if ((c == C_CTRL || c == C_W1C) && strb[0]) continue;
        apb_write(offset, 'hffff_ffff, strb, err);
        rd(offset, value);
        apb_write(offset, 'h0000_0000, strb, err);
        rd(offset, value);
      end
      apb_write(offset, rnd(), 0, err);
      rd(offset, value);
    end

    // nothing started, cleared or locked
    if (cfg_init_start) fail("INIT_START set by a write with PSTRB[0] clear");
    if (!cfg_sr_req) fail("SR_REQ cleared by a write with PSTRB[0] clear");
    if (m_error == 0) fail("error bits cleared by writes with PSTRB[0] clear");
    rd(R_ERROR, value);
    if (value == 0) fail("ERROR reads zero after writes with PSTRB[0] clear");
    for (int p = 0; p < NPC; p++)
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        rd(R_COUNTER + 'h40 * p + 4 * n, value);
        if (value != counts_before[p][n])
          fail($sformatf("PC%0d counter %0d changed from %0d to %0d with no event", p, n, counts_before[p][n], value));
      end
    apb_write(R_TIMING, 'h0, 'he, err);
    if (err) fail("timing register locked after writes to CTRL with PSTRB[0] clear");

    // a lane-0 write still acts
    wr(R_ERROR, 'hf, 'h1);
    rd(R_ERROR, value);
    wr(R_CTRL, 'h18, 'h1);
    rd(R_COUNTER, value);
    if (value != 0) fail("COUNTER_CLEAR with PSTRB[0] set left READS nonzero");
  endtask

  // Table accesses presented in reset, and back-to-back table writes and reads with no idle clock, so
  // every read and every strobe merge meets an entry that the transfer before it has just written.
  task automatic test_table_access();
    transfer_t t;
    int unsigned value;
    bit err;
    int entry;
    for (int round = 0; round < 8; round++) begin
      apb_gap_pct = 0;
      do_reset(0, 0);
      t.write = round % 2;
      // Every one of the first 12 entries has known nonzero bits after reset.
      t.addr = R_TABLE + 4 * pick(0, 11);
      t.data = rnd();
      t.strb = t.write ? pick(1, 14) : 0;
      apb_issued++;
      apb_queue.push_back(t);
      clocks(pick(1, 4));
      rst_n = 1;
      while (apb_done < apb_issued) @(negedge clk);
      rd(t.addr, value);
      for (int n = 0; n < 60; n++) begin
        entry = R_TABLE + 4 * pick(0, 31);
        apb_write(entry, rnd(), pick(0, 15), err);
        if (chance(50)) rd(entry, value);
        if (chance(30)) apb_write(entry, rnd(), pick(0, 15), err);
        if (chance(30)) rd(R_TABLE + 4 * pick(0, 31), value);
      end
      while (apb_done < apb_issued) @(negedge clk);
    end
    read_all();
  endtask

  task automatic test_update();
    int unsigned value;
    int long_holds[4] = '{398, 399, 450, 300};
    reset_with_access();
    phy_update_pct = 5;  // requests also arrive before READY
    forced_pct = 2;
    hold_min = 10;
    hold_max = 390;
    init_complete_at = now + 50;
    start_init('h8);
    wait_ready(3000);
    wr(R_UPDATE_INTERVAL, 3000);
    for (int n = 0; n < 150; n++) begin
      clocks(400);
      if (chance(30)) rd(R_STATUS, value);
      if (chance(10)) rd(R_ERROR, value);
    end
    // Updates held 1 us and just over. The bench drops the request a hold after the clock it
    // sees the ack, and the ack drops a clock later, so a hold of 398 keeps the ack 400 clocks.
    forced_pct = 0;
    wr(R_UPDATE_INTERVAL, 0);
    foreach (long_holds[i]) begin
      phy_update_pct = 0;
      for (int n = 0; n < 3000 && phy_state != UPD_IDLE; n++) @(negedge clk);
      hold_min = long_holds[i];
      hold_max = long_holds[i];
      phy_update_pct = 1000;
      clocks(2);
      phy_update_pct = 0;
      clocks(1200);
      rd(R_ERROR, value);
      wr(R_ERROR, 'hf);
    end
    if (n_phy_updates < 20) fail($sformatf("only %0d PHY updates", n_phy_updates));
    if (n_ctrl_updates < 5) fail($sformatf("only %0d controller updates", n_ctrl_updates));
    if (n_long_updates != 2) fail($sformatf("%0d update errors, expected 2", n_long_updates));
    if (n_forced_waits == 0) fail("no update ack waited for a forced refresh");
  endtask

  // Reset, then the default table up to READY
  task automatic init_to_ready();
    reset_with_access();
    init_complete_at = now;
    start_init('h8);
    wait_ready(3000);
  endtask

  // Controller updates whose ack comes just within 1 us and just after. The bench raises the ack
  // two clocks after its count runs out, so a count of 398 keeps the request 400 clocks.
  task automatic test_ctrl_hold();
    int unsigned value;
    int ack_counts[4] = '{397, 398, 399, 450};
    init_to_ready();
    foreach (ack_counts[i]) begin
      ctrl_ack_min = ack_counts[i];
      ctrl_ack_max = ack_counts[i];
      wr(R_UPDATE_INTERVAL, 1);
      for (int n = 0; n < 200 && !ctrl_update_req; n++) @(negedge clk);
      if (!ctrl_update_req) fail("no controller update for UPDATE_INTERVAL 1");
      wr(R_UPDATE_INTERVAL, 0);
      clocks(1200);
      rd(R_ERROR, value);
      wr(R_ERROR, 'hf);
    end
    if (n_ctrl_updates != 4) fail($sformatf("%0d controller updates, expected 4", n_ctrl_updates));
    if (n_long_updates != 2) fail($sformatf("%0d update errors, expected 2", n_long_updates));
  endtask

  // PHY requests that rise in a controller quiesce and while ctrl_update_req is held, with forced
  // refreshes. Each waits for the whole controller update, and its ack bound counts from the
  // clock ctrl_update_req drops.
  task automatic test_phy_in_ctrl();
    init_to_ready();
    forced_pct = 10;
    phy_update_pct = 20;
    hold_min = 5;
    hold_max = 60;
    ctrl_ack_max = 150;
    wr(R_UPDATE_INTERVAL, 200);
    clocks(60000);
    phy_update_pct = 0;
    forced_pct = 0;
    wr(R_UPDATE_INTERVAL, 0);
    clocks(1000);
    if (n_phy_in_quiesce < 5) fail($sformatf("only %0d PHY requests in a controller quiesce", n_phy_in_quiesce));
    if (n_phy_in_hold < 5) fail($sformatf("only %0d PHY requests while ctrl_update_req was set", n_phy_in_hold));
    if (n_ctrl_updates < 20) fail($sformatf("only %0d controller updates", n_ctrl_updates));
  endtask

  // PHY and controller updates with forced refresh. Refresh that is not forced must stop in the
  // clock after a PHY request is seen and stay stopped until the update ends, and in every
  // controller quiesce.
  task automatic test_update_forced();
    init_to_ready();
    forced_pct = 5;
    phy_update_pct = 4;
    hold_min = 5;
    hold_max = 200;
    ctrl_ack_max = 100;
    wr(R_UPDATE_INTERVAL, 700);
    clocks(40000);
    phy_update_pct = 0;
    forced_pct = 0;
    wr(R_UPDATE_INTERVAL, 0);
    clocks(1000);
    if (n_phy_updates < 10) fail($sformatf("only %0d PHY updates", n_phy_updates));
    if (n_ctrl_updates < 10) fail($sformatf("only %0d controller updates", n_ctrl_updates));
    if (n_forced_only < 500) fail($sformatf("only %0d clocks of forced refresh alone", n_forced_only));
  endtask

  task automatic test_interval();
    init_to_ready();
    check_interval_bound = 1;
    ctrl_ack_max = 40;
    wr(R_UPDATE_INTERVAL, 700);
    clocks(10000);
    wr(R_UPDATE_INTERVAL, 1500);
    clocks(10000);
    wr(R_UPDATE_INTERVAL, 0);
    clocks(3000);
    if (n_ctrl_updates < 15) fail($sformatf("only %0d controller updates", n_ctrl_updates));
  endtask

  // Controller updates while banks turn forced at random, often inside a quiesce.
  task automatic test_ctrl_forced();
    init_to_ready();
    forced_pct = 20;
    ctrl_ack_max = 40;
    wr(R_UPDATE_INTERVAL, 300);
    clocks(40000);
    wr(R_UPDATE_INTERVAL, 0);
    forced_pct = 0;
    clocks(1000);
    if (n_ctrl_updates < 20) fail($sformatf("only %0d controller updates", n_ctrl_updates));
    if (n_ctrl_forced < 5)
      fail($sformatf("only %0d controller quiesces met a forced refresh", n_ctrl_forced));
  endtask

  // SERVICE TIME
  // S worked by hand from the specification's formula for the default set and programmed sets at
  // both bench depths. The terms in clocks, depth 32 (depth 8 differs in the row term and the tick
  // count). E is the window extension, the burst is eight forced banks at two commands each with
  // the waiting bank last, and the tick takes the larger of the burst and tRFCab.
  //   default: P 6, Q 7, row cycles 20 and 25, turnaround 6, pair 57, E 13, window pair 77, row
  //            term 2,464 (616), once 333, burst 164 above tRFCab 140, tick 233 at 390,
  //            18 ticks (7): S 6,991 (2,580)
  // Set A has tRFCpb 176 and tRFCab 320 slots, and tXS 330.
  //   A:       burst 188 above tRFCab 160, tick 257, once 353, 22 ticks (8): S 8,471 (3,025)
  // Set B has tRCD and tRP of 10, tRAS 22, tRC 32, WR to PRE 16, tRFCpb 120 and tREFI 2,400 slots.
  //   B:       P 5, Q 7, row cycles 18 and 23, pair 53, E 12, window pair 76, row term
  //            2,432 (608), burst 160, tick 225 at 300, once 333, no tick count closes the sum at
  //            depth 32, 13 ticks at depth 8: S 3,866
  // Sets D and E program same-group limits below their other-group partners, which the registers
  // apply between every two banks. D has tRRDS 60 over tRRDL 2 and WR to RD 40 over 9 (other
  // group over same group). E has WR to RD 40 over 9, tRAS 10 and tCCDL 0, which counts as 2.
  //   D:       L 30, row cycles 30 and 30, turnaround 20, pair 100 above the window pair 77, row
  //            term 3,200 (800), once 333, tick 233, 23 ticks (8): S 8,892 (2,997)
  //   E:       row open 11 and 18, row cycles 18 and 25, turnaround 20, pair 83, row term
  //            2,656 (664), once 333, tick 233, 20 ticks (7): S 7,649 (2,628)
  // Set K has tRREFD 20 slots, so a REFpb that follows another waits 13 clocks, and a chunk needs
  // 35 clocks of the 30-clock window reach.
  //   K:       Q 13, row cycles 26 and 31, pair 69, row term 2,464 (616), burst 218, tick 287,
  //            28 ticks (10): S 10,833 (3,819)
  // Set L has tRCD 14 and tRFCab 360 slots, so E is 14 and the fallback sets the tick.
  //   L:       row cycles 20 and 26, pair 58, window pair 78, row term 2,496 (624), tick 251,
  //            once 373, 21 ticks (8): S 8,140 (3,005)
  // Set F has tRREFD 194 slots, so Q is 100, a chunk needs 122 clocks of the window reach and the
  // tick of 1,070 is above the interval of 390. Set G has tREFI 1,500 slots, an interval of 187
  // below the tick of 233. Set J has tREFI 1,880 slots, an interval of 235 just above the tick,
  // and no count of up to 32 ticks closes the sum at either depth. Sets H10 and H11 have tRREFD 10
  // and 11 slots, which put the reach at 30 and 31 clocks, the tick at 242 and 251, and S at
  // 7,395 (2,643) and 8,068 (2,706).
  // Set C has tRAS 40 and tRC 52, so a chunk needs 36 clocks of a 30-clock window reach.
  localparam int SERVICE_NONE = 'h7fff_ffff;

  task automatic check_urgent(string what, int service);
    int unsigned expected = (service > m_age_cap) ? m_age_cap / 2 : m_age_cap - service;
    clocks(SERVICE_SETTLE);
    if (cfg_urgent_age !== expected[RSD_AGE_W-1:0])
      fail($sformatf("%s: cfg_urgent_age %0d with AGE_CAP %0d, expected %0d for S of %0d", what,
                     cfg_urgent_age, m_age_cap, expected, service));
  endtask

  task automatic set_timing(int index, int slots);
    wr(R_TIMING + 4 * index, slots);
  endtask

  // The bit is cleared once the setting has settled, so the read shows the setting alone.
  task automatic expect_age_bound(string what, bit expected);
    int unsigned value;
    clocks(SERVICE_SETTLE);
    wr(R_ERROR, AGE_BOUND_BIT);
    clocks(4);
    rd(R_ERROR, value);
    if (((value & AGE_BOUND_BIT) != 0) != expected)
      fail($sformatf("%s: ERROR.AGE_BOUND %0d, expected %0d", what, (value & AGE_BOUND_BIT) != 0,
                     expected));
  endtask

  // One timing register programmed from reset, with the largest cap, and the bit read after INIT_START.
  task automatic bound_after_init(string what, int index, int slots, bit expected);
    reset_with_access();
    set_timing(index, slots);
    wr(R_AGE_CAP, 'h3fff);
    init_complete_at = now;
    start_init('h8);
    wait_ready(3000);
    expect_age_bound(what, expected);
  endtask

  task automatic test_service();
    int service_default = (QUEUE_DEPTH == 32) ? 6991 : 2580;
    int service_a = (QUEUE_DEPTH == 32) ? 8471 : 3025;
    int service_b = (QUEUE_DEPTH == 32) ? SERVICE_NONE : 3866;
    int service_d = (QUEUE_DEPTH == 32) ? 8892 : 2997;
    int service_e = (QUEUE_DEPTH == 32) ? 7649 : 2628;
    int service_k = (QUEUE_DEPTH == 32) ? 10833 : 3819;
    int service_l = (QUEUE_DEPTH == 32) ? 8140 : 3005;
    int service_h11 = (QUEUE_DEPTH == 32) ? 8068 : 2706;
    int unsigned value;
    if (QUEUE_DEPTH != 32 && QUEUE_DEPTH != 8) fail("no hand-worked service time at this depth");
    reset_with_access();
    check_urgent("default set, default cap", service_default);
    if (cfg_urgent_age !== RSD_AGE_W'(AGE_CAP_RESET - service_default))
      fail($sformatf("cfg_urgent_age %0d at the reset registers, expected %0d", cfg_urgent_age,
                     AGE_CAP_RESET - service_default));
    wr(R_AGE_CAP, 'h3fff);
    check_urgent("default set", service_default);

    set_timing(13, 176);
    set_timing(14, 320);
    set_timing(16, 330);
    check_urgent("set A", service_a);
    wr(R_AGE_CAP, AGE_CAP_RESET);
    check_urgent("set A, default cap", service_a);
    wr(R_AGE_CAP, 'h3fff);
    foreach (TIMING_RESET[n]) set_timing(n, TIMING_RESET[n]);

    set_timing(0, 10);
    set_timing(1, 10);
    set_timing(2, 22);
    set_timing(3, 32);
    set_timing(12, 16);
    set_timing(13, 120);
    set_timing(19, 2400);
    check_urgent("set B", service_b);
    foreach (TIMING_RESET[n]) set_timing(n, TIMING_RESET[n]);

    set_timing(4, 60);
    set_timing(5, 2);
    set_timing(10, 40);
    set_timing(11, 9);
    check_urgent("set D", service_d);
    foreach (TIMING_RESET[n]) set_timing(n, TIMING_RESET[n]);

    set_timing(2, 10);
    set_timing(7, 0);
    set_timing(10, 40);
    set_timing(11, 9);
    check_urgent("set E", service_e);
    foreach (TIMING_RESET[n]) set_timing(n, TIMING_RESET[n]);

    set_timing(15, 20);
    check_urgent("set K", service_k);
    set_timing(15, TIMING_RESET[15]);
    set_timing(0, 14);
    set_timing(14, 360);
    check_urgent("set L", service_l);
    foreach (TIMING_RESET[n]) set_timing(n, TIMING_RESET[n]);

    set_timing(15, 194);
    check_urgent("set F", SERVICE_NONE);
    set_timing(15, TIMING_RESET[15]);
    set_timing(19, 1500);
    check_urgent("set G", SERVICE_NONE);
    set_timing(19, 1880);
    check_urgent("set J", SERVICE_NONE);
    set_timing(19, TIMING_RESET[19]);
    set_timing(15, 11);
    check_urgent("set H11", service_h11);
    set_timing(15, TIMING_RESET[15]);

    // no bound from INIT_START on
    set_timing(2, 40);
    set_timing(3, 52);
    init_complete_at = now;
    expect_age_bound("set C before INIT_START", 0);
    start_init('h8);
    wait_ready(3000);
    expect_age_bound("set C", 1);

    // every register at its reset value gives a bound from INIT_START on
    init_to_ready();
    check_urgent("default set after INIT_START", service_default);
    rd(R_ERROR, value);
    if (value & AGE_BOUND_BIT) fail("ERROR.AGE_BOUND set with every register at its reset value");
    if (irq !== 1'b0) fail("irq set with every register at its reset value");
    expect_age_bound("default set", 0);
    wr(R_AGE_CAP, 'h3fff);
    expect_age_bound("default set, largest cap", 0);
    wr(R_UPDATE_INTERVAL, service_default - 1);
    expect_age_bound("UPDATE_INTERVAL below S", 1);
    wr(R_UPDATE_INTERVAL, service_default);
    expect_age_bound("UPDATE_INTERVAL at S", 0);
    wr(R_UPDATE_INTERVAL, 0);
    wr(R_AGE_CAP, service_default - 1);
    check_urgent("AGE_CAP below S", service_default);
    expect_age_bound("AGE_CAP below S", 1);
    wr(R_AGE_CAP, service_default);
    check_urgent("AGE_CAP at S", service_default);
    expect_age_bound("AGE_CAP at S", 0);

    // settings that give no bound once INIT_START is set, and one at the edge that gives one
    bound_after_init("set F", 15, 194, 1);
    bound_after_init("set G", 19, 1500, 1);
    bound_after_init("set J", 19, 1880, 1);
    bound_after_init("set H10", 15, 10, 0);
    bound_after_init("set H11", 15, 11, 1);
  endtask

  task automatic test_random();
    for (int run = 0; run < 4; run++) begin
      bit err;
      int unsigned value;
      int length = pick(5000, 30000);
      reset_with_access();
      apb_gap_pct = pick(0, 80);
      event_pct = pick(0, 80);
      error_pct = pick(0, 30);
      skew_acks = 0;
      forced_pct = pick(0, 5);
      phy_update_pct = pick(0, 5);
      hold_min = 1;
      hold_max = 400;
      init_complete_at = now + pick(0, 500);
      if (chance(50)) wr(R_INIT_LEN, pick(0, 12));
      if (chance(50)) wr(R_UPDATE_INTERVAL, pick(300, 5000));
      for (int n = 0; n < length; n += 20) begin
        if (chance(3) && !m_ctrl[0]) start_init(rnd() & 'h1e);
        case (rnd() % 4)
          0: apb_read(writable_offset(), value, err);
          1: apb_read(chance(10) ? unmapped_offset() : int'(rnd() % 'h280) & ~3, value, err);
          2: begin
            int offset = writable_offset();
            if (offset != R_CTRL || chance(20)) apb_write(offset, legal_value(offset), legal_strobe(offset), err);
          end
          default: clocks(20);
        endcase
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h2545_f491 ^ (seed * 32'h0101_0101);
    // The reset falls before the first clock edge, so no flop waits for a clock to be reset.
    #1 rst_n = 1'b0;
    defaults();
    apb_phase = 0;
    apb_issued = 0;
    apb_done = 0;
    do_reset(3);
    case (test_name)
      "registers": test_registers();
      "errors": test_errors();
      "counters": test_counters();
      "init_default": test_init_default();
      "init_table": test_init_table();
      "init_skew": test_init_skew();
      "strobes": test_strobes();
      "table_access": test_table_access();
      "update": test_update();
      "interval": test_interval();
      "ctrl_forced": test_ctrl_forced();
      "ctrl_hold": test_ctrl_hold();
      "phy_in_ctrl": test_phy_in_ctrl();
      "update_forced": test_update_forced();
      "random": test_random();
      "service": test_service();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    while (apb_done < apb_issued) @(negedge clk);
    clocks(5);
    $display("INFO %s: %0d APB accesses (%0d with PSLVERR, %0d wait states), %0d table commands (%0d issued by the two PCs in different clocks), %0d PHY updates (%0d long, %0d waited for forced refresh), %0d controller updates (%0d met a forced refresh), %0d PHY requests in a controller quiesce and %0d in its hold",
             test_name, apb_accesses, apb_errors_seen, apb_wait_states, commands_done, skew_cases, n_phy_updates,
             n_long_updates, n_forced_waits, n_ctrl_updates, n_ctrl_forced, n_phy_in_quiesce, n_phy_in_hold);
    if (apb_accesses == 0) fail("no APB access completed");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
