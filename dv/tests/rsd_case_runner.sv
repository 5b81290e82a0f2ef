`timescale 1ps / 1ps

module rsd_case_runner #(
    parameter int NUM_BANKS = 48,
    parameter int QUEUE_DEPTH = 32
) ();

  import rsd_tb_pkg::*;
  import rsd_model_pkg::*;

  // AGE CHECKER RESULTS
  import "DPI-C" function longint rsd_age_wait_max(
    input int pc,
    input int write
  );
  import "DPI-C" function longint rsd_age_served(
    input int pc,
    input int write
  );

  localparam int NUM_PC = 2;
  localparam int NUM_IDS = 256;
  localparam int CLOCK_PS = 2500;
  localparam int ROW_BITS = 15;
  localparam int DEFAULT_TIMEOUT = 200000;
  localparam int READY_TIMEOUT = 20000;
  localparam int UPDATE_ACK_LIMIT = 236;  // clocks, the specification's bound with two REFab first

  // REGISTERS
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_ERROR = 12'h008;
  localparam int CTRL_INIT_START = 0;
  localparam int STATUS_READY = 0;
  localparam logic [31:0] ERRORS_NEVER = 32'he;  // debt limit, age cap, update too long

  // ROW COMMANDS ON THE PORT
  localparam int CMD_ACT = 0;
  localparam int CMD_PRE = 1;
  localparam int CMD_PREA = 2;
  localparam int CMD_REFPB = 3;
  localparam int CMD_REFAB = 4;
  localparam int CMD_SRE = 6;
  localparam int CMD_SRX = 7;

  // PHY UPDATE ACKNOWLEDGE BOUND
  localparam int ACK_BASE = 96;  // clocks with no refresh before the ack
  localparam int DEBT_FORCED = 6;  // refresh debt of a forced bank

  // Reset hash masks of PC, BG0, BG1, BA0 and BA1.
  localparam logic [14:0] MASK_RESET[5] = '{15'h0421, 15'h0842, 15'h1084, 15'h2108, 15'h4210};

  // CASE TEXT
  string case_name = "";
  string case_path = "";
  string lines[$];  // operations without comments
  int line_number[$];  // source line of each operation
  int block_end[$];  // for an opening line its end, for an end its opening line
  longint symbols[string];

  // RUN STATE
  int current_line = 0;
  int background_active = 0;
  int read_limit = 0;  // clocks from AR handshake to RLAST, 0 for none
  bit aborted = 1'b0;
  bit group_busy = 1'b0;  // a same_clock group owns the request channels

  typedef struct {
    int first;
    int last;
    longint index;
  } block_t;

  block_t background_requests[$];

  typedef struct {
    int start;
    int stop;
    longint count;
    longint index;
  } frame_t;

  // STRING HELPERS
  function automatic bit is_space(byte c);
    return c == " " || c == "\t" || c == "\r" || c == "\n";
  endfunction

  function automatic void split(input string text, output string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || is_space(text.getc(i))) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit is_name_char(byte c);
    return (c >= "a" && c <= "z") || (c >= "A" && c <= "Z") || (c >= "0" && c <= "9") || c == "_" || c == "$";
  endfunction

  function automatic bit parse_number(input string text, output longint value);
    longint v = 0;
    int digit;
    byte c;
    value = 0;
    if (text.len() == 0) return 0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X")) begin
      for (int i = 2; i < text.len(); i++) begin
        c = text.getc(i);
        if (c >= "0" && c <= "9") digit = c - "0";
        else if (c >= "a" && c <= "f") digit = c - "a" + 10;
        else if (c >= "A" && c <= "F") digit = c - "A" + 10;
        else if (c == "_") continue;
        else return 0;
        v = v * 16 + digit;
      end
    end else begin
      for (int i = 0; i < text.len(); i++) begin
        c = text.getc(i);
        if (c == "_") continue;
        if (c < "0" || c > "9") return 0;
        v = v * 10 + (c - "0");
      end
    end
    value = v;
    return 1;
  endfunction

  // EXPRESSIONS
  // Sums and products of numbers, symbols and the loop index $i, with no
  // parentheses and no spaces.
  function automatic bit operand(input string text, input longint index, output longint value);
    value = 0;
    if (text == "$i") begin
      value = index;
      return 1;
    end
    if (text.len() > 0 && text.getc(0) >= "0" && text.getc(0) <= "9") return parse_number(text, value);
    if (!symbols.exists(text)) return 0;
    value = symbols[text];
    return 1;
  endfunction

  function automatic bit evaluate(input string text, input longint index, output longint value);
    longint total = 0, term = 1, v;
    int sign = 1;
    int i = 0, start;
    bit need_operand = 1;
    value = 0;
    if (text.len() == 0) return 0;
    if (text.getc(0) == "-") begin
      sign = -1;
      i = 1;
    end
    while (i < text.len()) begin
      byte c = text.getc(i);
      if (need_operand) begin
        start = i;
        while (i < text.len() && is_name_char(text.getc(i))) i++;
        if (i == start) return 0;
        if (!operand(text.substr(start, i - 1), index, v)) return 0;
        term = term * v;
        need_operand = 0;
      end else if (c == "*") begin
        need_operand = 1;
        i++;
      end else if (c == "+" || c == "-") begin
        total = total + sign * term;
        sign = (c == "-") ? -1 : 1;
        term = 1;
        need_operand = 1;
        i++;
      end else begin
        return 0;
      end
    end
    if (need_operand) return 0;
    value = total + sign * term;
    return 1;
  endfunction

  // Syntax alone, for the check before the run: symbols may be defined later.
  function automatic bit expression_syntax(input string text);
    bit need_operand = 1;
    int i = 0, start;
    if (text.len() == 0) return 0;
    if (text.getc(0) == "-") i = 1;
    while (i < text.len()) begin
      byte c = text.getc(i);
      if (need_operand) begin
        start = i;
        while (i < text.len() && is_name_char(text.getc(i))) i++;
        if (i == start) return 0;
        need_operand = 0;
      end else if (c == "*" || c == "+" || c == "-") begin
        need_operand = 1;
        i++;
      end else begin
        return 0;
      end
    end
    return !need_operand;
  endfunction

  // STROBE PATTERNS
  // all, none, lo and hi (bytes 0-15 or 16-31 of every column), cols:<hex>
  // (whole columns of the 128-byte block), bytes:<first>-<last> (lanes of the
  // block) and mask:<hex> (128 lanes).
  function automatic bit strobe_pattern(input string pattern, output logic [127:0] lanes);
    longint first, last, value;
    int dash;
    lanes = '0;
    if (pattern == "all") begin
      lanes = '1;
      return 1;
    end
    if (pattern == "none") return 1;
    if (pattern == "lo" || pattern == "hi") begin
      for (int lane = 0; lane < 128; lane++) lanes[lane] = ((lane % 32) < 16) == (pattern == "lo");
      return 1;
    end
    if (pattern.len() > 5 && pattern.substr(0, 4) == "cols:") begin
      if (!parse_number({"0x", pattern.substr(5, pattern.len() - 1)}, value) || value > 15) return 0;
      for (int lane = 0; lane < 128; lane++) lanes[lane] = value[lane/32];
      return 1;
    end
    if (pattern.len() > 6 && pattern.substr(0, 5) == "bytes:") begin
      dash = -1;
      for (int i = 6; i < pattern.len(); i++) if (pattern.getc(i) == "-") dash = i;
      if (dash < 7 || dash == pattern.len() - 1) return 0;
      if (!parse_number(pattern.substr(6, dash - 1), first)) return 0;
      if (!parse_number(pattern.substr(dash + 1, pattern.len() - 1), last)) return 0;
      if (first > last || last > 127) return 0;
      for (longint lane = first; lane <= last; lane++) lanes[lane] = 1'b1;
      return 1;
    end
    if (pattern.len() > 5 && pattern.substr(0, 4) == "mask:") begin
      if (pattern.len() - 5 > 32) return 0;
      for (int i = 5; i < pattern.len(); i++) begin
        byte c = pattern.getc(i);
        int digit;
        if (c >= "0" && c <= "9") digit = c - "0";
        else if (c >= "a" && c <= "f") digit = c - "a" + 10;
        else if (c >= "A" && c <= "F") digit = c - "A" + 10;
        else return 0;
        lanes = (lanes << 4) | 128'(digit);
      end
      return 1;
    end
    return 0;
  endfunction

  // Payload words come from the seed, the beat and the word index.
  function automatic logic [31:0] payload_word(input longint seed, input int beat, input int word);
    logic [31:0] x;
    x = 32'(seed) * 32'h9e37_79b1;
    x ^= 32'(seed >> 32) * 32'h7feb_352d;
    x ^= 32'(beat) * 32'h85eb_ca77;
    x ^= 32'(word) * 32'hc2b2_ae3d;
    x ^= x >> 15;
    x *= 32'h2c1b_3c6d;
    x ^= x >> 12;
    x *= 32'h297a_2d39;
    x ^= x >> 15;
    return x;
  endfunction

  // ADDRESS MAP
  function automatic void decode(input logic [31:0] address, output int pc, output int bank, output int row,
                                 output int col);
    logic [14:0] r;
    logic [1:0] bg, ba;
    r = address[29:15];
    pc = int'(address[7] ^ (^(r & MASK_RESET[0])));
    bg = address[9:8] ^ {^(r & MASK_RESET[2]), ^(r & MASK_RESET[1])};
    ba = address[14:13] ^ {^(r & MASK_RESET[4]), ^(r & MASK_RESET[3])};
    bank = int'(address[31:30]) * 16 + int'(bg) * 4 + int'(ba);
    row = int'(r);
    col = int'({address[12:10], address[6:5]});
  endfunction

  function automatic logic [31:0] chunk_address(input int sid, input int pc, input int bg, input int ba, input int row,
                                                input int chunk);
    logic [14:0] r;
    logic [31:0] a;
    r = 15'(row);
    a = '0;
    a[31:30] = 2'(sid);
    a[29:15] = r;
    a[12:10] = 3'(chunk);
    a[7] = pc[0] ^ (^(r & MASK_RESET[0]));
    a[8] = bg[0] ^ (^(r & MASK_RESET[1]));
    a[9] = bg[1] ^ (^(r & MASK_RESET[2]));
    a[13] = ba[0] ^ (^(r & MASK_RESET[3]));
    a[14] = ba[1] ^ (^(r & MASK_RESET[4]));
    return a;
  endfunction

  function automatic longint column_key(input int pc, input int bank, input int row, input int col);
    return (longint'(pc) << 40) | (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
  endfunction

  // PORT MONITOR
  // Column commands per (PC, bank, row, column), refreshes per bank, and the
  // wait of every read from AR handshake to RLAST.
  int open_row[NUM_PC][64];
  longint unsigned rd_count[longint];
  longint unsigned wr_count[longint];
  longint unsigned act_count[longint];  // keyed by row, column 0
  longint unsigned refpb_count[NUM_PC][64];
  longint unsigned refab_count[NUM_PC];
  int limits_pushed[$];  // read limit of each queued AR, in push order
  longint read_start[NUM_IDS][$];
  int read_limit_of[NUM_IDS][$];
  int worst_read_wait = 0;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (tb_top.phy_row_valid[pc]) begin
          automatic int bank = int'({tb_top.phy_row_sid[pc*2+:2], tb_top.phy_row_bg[pc*2+:2], tb_top.phy_row_ba[pc*2+:2]});
          case (int'(tb_top.phy_row_cmd[pc*3+:3]))
            CMD_ACT: begin
              automatic longint row_key;
              open_row[pc][bank] = int'(tb_top.phy_row_row[pc*ROW_BITS+:ROW_BITS]);
              row_key = column_key(pc, bank, open_row[pc][bank], 0);
              act_count[row_key] = act_count.exists(row_key) ? act_count[row_key] + 1 : 1;
            end
            CMD_REFPB: refpb_count[pc][bank]++;
            CMD_REFAB: refab_count[pc]++;
            default: ;
          endcase
        end
        for (int slot = 0; slot < 2; slot++) begin
          automatic int port = pc * 2 + slot;
          if (tb_top.phy_col_valid[port]) begin
            automatic int bank = int'({tb_top.phy_col_sid[port*2+:2], tb_top.phy_col_bg[port*2+:2], tb_top.phy_col_ba[port*2+:2]});
            automatic longint key = column_key(pc, bank, open_row[pc][bank], int'(tb_top.phy_col_col[port*5+:5]));
            if (tb_top.phy_col_write[port]) wr_count[key] = wr_count.exists(key) ? wr_count[key] + 1 : 1;
            else rd_count[key] = rd_count.exists(key) ? rd_count[key] + 1 : 1;
          end
        end
      end

      if (tb_top.s_axi_arvalid && tb_top.s_axi_arready) begin
        automatic int id = int'(tb_top.s_axi_arid);
        read_start[id].push_back(longint'(cycle));
        read_limit_of[id].push_back(limits_pushed.size() > 0 ? limits_pushed.pop_front() : 0);
      end
      if (tb_top.s_axi_rvalid && tb_top.s_axi_rready && tb_top.s_axi_rlast) begin
        automatic int id = int'(tb_top.s_axi_rid);
        if (read_start[id].size() > 0) begin
          automatic int waited = int'(longint'(cycle) - read_start[id].pop_front());
          automatic int limit = read_limit_of[id].pop_front();
          if (limit > 0 && waited > worst_read_wait) worst_read_wait = waited;
          if (limit > 0 && waited > limit)
            fail("case", $sformatf("read of ID %0d took %0d clocks from AR to RLAST, limit %0d", id, waited, limit));
        end
      end
    end
  end

  function automatic void forget_reads();
    limits_pushed.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      read_start[id].delete();
      read_limit_of[id].delete();
    end
  endfunction

  function automatic void clear_counts();
    rd_count.delete();
    wr_count.delete();
    act_count.delete();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      refab_count[pc] = 0;
      for (int bank = 0; bank < 64; bank++) refpb_count[pc][bank] = 0;
    end
  endfunction

  function automatic longint unsigned count_of(input bit write, input logic [31:0] address);
    int pc, bank, row, col;
    longint key;
    decode(address, pc, bank, row, col);
    key = column_key(pc, bank, row, col);
    if (write) return wr_count.exists(key) ? wr_count[key] : 0;
    return rd_count.exists(key) ? rd_count[key] : 0;
  endfunction

  function automatic longint unsigned acts_of(input logic [31:0] address);
    int pc, bank, row, col;
    longint key;
    decode(address, pc, bank, row, col);
    key = column_key(pc, bank, row, 0);
    return act_count.exists(key) ? act_count[key] : 0;
  endfunction

  // IRQ AND ROWS OPENED FOR A COLUMN
  // While irq_check is on, the first clock with irq high fails the case. While act_served_check is on, a
  // PRE of a bank after its ACT and before any column to it fails the case, unless the next row command of
  // the bank is its REFpb or a REFab, which makes the PRE one of refresh. Every entry must be urgent from its
  // acceptance for that check to hold, so a case arms it only with AGE_CAP at S.
  bit irq_armed = 1'b0;
  bit irq_seen = 1'b0;
  bit act_armed = 1'b0;
  bit act_open[NUM_PC][64];  // ACT seen and no column to the bank since
  longint act_clock[NUM_PC][64];
  longint pre_clock[NUM_PC][64];  // PRE after an ACT with no column, waiting for the next row command
  int act_row[NUM_PC][64];
  longint acts_served = 0;
  longint pres_refresh = 0;
  longint acts_closed = 0;

  function automatic void act_check_clear();
    for (int pc = 0; pc < NUM_PC; pc++)
      for (int bank = 0; bank < 64; bank++) begin
        act_open[pc][bank] = 1'b0;
        pre_clock[pc][bank] = -1;
      end
    acts_served = 0;
    pres_refresh = 0;
    acts_closed = 0;
  endfunction

  always @(posedge tb_top.clk) begin
    if (irq_armed && tb_top.rst_n && tb_top.irq && !irq_seen) begin
      irq_seen = 1'b1;
      case_error($sformatf("irq high in clock %0d", cycle));
    end
    if (!tb_top.rst_n) begin
      act_check_clear();
    end else if (act_armed) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int slot = 0; slot < 2; slot++) begin
          automatic int port = pc * 2 + slot;
          if (tb_top.phy_col_valid[port]) begin
            automatic int bank = int'({tb_top.phy_col_sid[port*2+:2], tb_top.phy_col_bg[port*2+:2], tb_top.phy_col_ba[port*2+:2]});
            if (act_open[pc][bank]) acts_served++;
            act_open[pc][bank] = 1'b0;
          end
        end
        if (tb_top.phy_row_valid[pc]) begin
          automatic int bank = int'({tb_top.phy_row_sid[pc*2+:2], tb_top.phy_row_bg[pc*2+:2], tb_top.phy_row_ba[pc*2+:2]});
          automatic int cmd = int'(tb_top.phy_row_cmd[pc*3+:3]);
          if (cmd == CMD_REFAB || cmd == CMD_PREA) begin
            for (int other = 0; other < 64; other++) begin
              if (pre_clock[pc][other] >= 0) pres_refresh++;
              pre_clock[pc][other] = -1;
              act_open[pc][other] = 1'b0;
            end
          end else if (pre_clock[pc][bank] >= 0 && cmd == CMD_REFPB) begin
            pres_refresh++;
            pre_clock[pc][bank] = -1;
          end else if (pre_clock[pc][bank] >= 0) begin
            acts_closed++;
            case_error($sformatf("PC%0d bank %0d row %0d opened in clock %0d and precharged in clock %0d with no column between, for no refresh",
                                 pc, bank, act_row[pc][bank], act_clock[pc][bank], pre_clock[pc][bank]));
            pre_clock[pc][bank] = -1;
          end
          if (cmd == CMD_PRE && act_open[pc][bank]) pre_clock[pc][bank] = longint'(cycle);
          act_open[pc][bank] = (cmd == CMD_ACT);
          if (cmd == CMD_ACT) begin
            act_clock[pc][bank] = longint'(cycle);
            act_row[pc][bank] = int'(tb_top.phy_row_row[pc*ROW_BITS+:ROW_BITS]);
          end
        end
      end
    end
  end

  // ERRORS
  function automatic string where();
    return $sformatf("%s.case line %0d", case_name, current_line);
  endfunction

  function automatic void case_error(input string message);
    fail("case", {where(), ": ", message});
  endfunction

  // READING THE FILE
  function automatic int arity_ok(input string op, input int args);
    case (op)
      "init", "count_reset", "same_clock", "background", "end": return args == 0;
      "reset", "wait", "rready", "bready", "temperature", "repeat", "throttle_reads", "read_limit", "no_accept",
      "expect_no_hang", "expect_checked", "debt_check", "ctrl_update_check", "wait_tick", "expect_phy_waits",
          "expect_forced_in_quiesce":
      return args == 1;
      "barrier", "join", "check_errors": return args <= 1;
      "apb_write", "apb_write_error", "let", "phy_update": return args == 2;
      "apb_expect": return args == 2 || args == 3;
      "apb_at_least": return args == 2;
      "ctrl_update_delay": return args == 1 || args == 2;
      "expect_refreshes", "expect_quiesce_refresh": return args == 2;
      "wait_signal", "wait_row": return args == 3;
      "timing": return args == 2;
      "expect_debt": return args == 3;
      "within", "phy_update_train", "act_order": return args == 3;
      "wait_columns": return args == 4;
      "ar", "expect_columns": return args == 5;
      "addr", "aw": return args == 7;
      "draw": return args == 3;
      "service", "bready_pct", "rready_pct", "throttle_requests": return args == 1;
      "hot_blocks": return args == 3;
      "hot_request": return args == 4;
      "sensor", "debt_limit_rounds", "device_timing": return args == 2;
      "expect_refresh_spacing": return args == 4;
      "forget_debt": return args == 0;
      "expect_owed_at_update": return args == 1;
      "expect_age_checked", "expect_age_wait": return args == 1;
      "throttle_writes", "irq_check", "act_served_check": return args == 1;
      default: return -1;
    endcase
  endfunction

  // PORT SIGNALS AND ROW COMMANDS BY NAME
  function automatic int signal_index(input string name);
    case (name)
      "phy_update_req": return 0;
      "phy_update_ack": return 1;
      "ctrl_update_req": return 2;
      "ctrl_update_ack": return 3;
      "pc0_in_sr": return 4;
      "pc1_in_sr": return 5;
      default: return -1;
    endcase
  endfunction

  function automatic int row_command_code(input string name);
    case (name)
      "act": return 0;
      "pre": return 1;
      "prea": return 2;
      "refpb": return CMD_REFPB;
      "refab": return CMD_REFAB;
      "mrs": return 5;
      "sre": return CMD_SRE;
      "srx": return CMD_SRX;
      default: return -1;
    endcase
  endfunction

  // Self-refresh of each PC as the port shows it, from the SRE to the SRX
  bit in_self_refresh[NUM_PC];

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      in_self_refresh = '{default: 1'b0};
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_SRE) in_self_refresh[pc] = 1'b1;
        if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_SRX) in_self_refresh[pc] = 1'b0;
      end
    end
  end

  // CONTROLLER UPDATE QUIESCE
  // A controller-initiated update waits for no bank to be forced before it starts, so ctrl_update_req must rise
  // within the acknowledge bound of the specification, counted from the clock in which the update fell due. The
  // PHY model works the per-PC bound from the refresh it saw since then and checks it with the fixed figure. The
  // update falls due when the clocks counted from READY, or from the end of the last controller update, reach
  // UPDATE_INTERVAL, and the count pauses while any update is up, up to the clock after phy_update_ack drops.
  // READY is taken as the first AXI ready, as the device model takes it.
  // An update that is due while a PHY update is open, from its request to the last clock of its ack, and
  // before ctrl_update_req rises waits for that PHY update, so the bound and its refresh count restart in
  // the clock after the ack drops. That covers a PHY request raised in the controller quiesce.
  bit ctrl_check = 1'b0;
  int ctrl_checked = 0;
  int ctrl_latency_max = 0;
  int ctrl_refresh_max = 0;  // REFpb and REFab of one PC in one quiesce
  longint ctrl_interval = 0;
  longint ctrl_count = 0;
  bit ctrl_counting = 1'b0;
  longint ctrl_due = -1;
  int ctrl_refabs[NUM_PC];
  int ctrl_refpbs[NUM_PC];
  bit ctrl_request_q = 1'b0;
  bit axi_open_q = 1'b0;
  int quiesce_sres = 0;  // SRE between a controller update falling due and its request
  int update_srxs = 0;  // SRX between a PHY update request and its ack
  int held_sres = 0;  // SRE within a few clocks after a PHY update ack drops
  longint ack_drop = -100;
  bit ack_q = 1'b0;
  bit ctrl_phy_wait = 1'b0;  // the due update waits for a PHY update
  int ctrl_phy_waits = 0;  // checked updates that waited for one
  bit ctrl_moved = 1'b0;

  // A controller update that falls due with no bank forced starts at once, and its quiesce waits for the
  // drain alone, so ctrl_update_req rises within 96 clocks even when a tick forces banks meanwhile. The
  // controller sees a REFpb on its debts a few clocks after the port (7 clocks, as the acknowledge bound
  // states), so a due clock counts as clear after 8 clocks without a forced bank in the device models. A
  // tick already due there counts, because the device models apply ticks with their next command.
  localparam int CLEAR_CLOCKS = 8;
  localparam int START_CLOCKS = 2;  // the due clock as the runner counts it, and the start clock
  longint forced_seen = -1;  // last clock with a bank at the forced level
  bit ctrl_due_clear = 1'b0;
  bit ctrl_forced_after = 1'b0;  // a bank turned forced after a clear due clock
  int ctrl_clear_checked = 0;
  int ctrl_clear_forced = 0;

  function automatic bit bank_forced_now();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int pending = (pc == 0) ? int'(tb_top.u_phy.g_pc[0].u_dev.device.clocks_to_tick($time) <= 0) :
          int'(tb_top.u_phy.g_pc[1].u_dev.device.clocks_to_tick($time) <= 0);
      for (int bank = 0; bank < NUM_BANKS; bank++)
        if (tb_top.u_phy.refresh_debt(pc, bank) + pending >= DEBT_FORCED) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A controller update falls due in the next clock, and its counts restart
  function automatic void ctrl_due_after(input longint clock);
    ctrl_due = clock + 1;
    ctrl_due_clear = forced_seen < 0 || clock - forced_seen >= CLEAR_CLOCKS;
    ctrl_forced_after = 1'b0;
    ctrl_refabs = '{default: 0};
    ctrl_refpbs = '{default: 0};
  endfunction

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      ctrl_interval = 0;
      ctrl_counting = 1'b0;
      ctrl_due = -1;
      ctrl_request_q = 1'b0;
      axi_open_q = 1'b0;
      forced_seen = -1;
      ctrl_due_clear = 1'b0;
      ctrl_forced_after = 1'b0;
      ack_q = 1'b0;
      ctrl_phy_wait = 1'b0;
      ctrl_moved = 1'b0;
    end else begin
      bit any_update;
      any_update = tb_top.phy_update_req || tb_top.phy_update_ack || ack_q || tb_top.ctrl_update_req;
      if (tb_top.axi_open && !axi_open_q) begin
        ctrl_counting = 1'b1;
        ctrl_count = 0;
      end
      axi_open_q = tb_top.axi_open;
      if (tb_top.s_apb_psel && tb_top.s_apb_penable && tb_top.s_apb_pready && tb_top.s_apb_pwrite &&
          !tb_top.s_apb_pslverr && tb_top.s_apb_paddr == 12'h0d4)
        ctrl_interval = longint'(tb_top.s_apb_pwdata[23:0]);
      if (ctrl_counting && !any_update && ctrl_due < 0) ctrl_count++;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (tb_top.phy_update_req && !tb_top.phy_update_ack && tb_top.phy_row_valid[pc] &&
            int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_SRX)
          update_srxs++;
        if (longint'(cycle) - ack_drop <= 4 && tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_SRE)
          held_sres++;
      end
      if (ack_q && !tb_top.phy_update_ack) ack_drop = longint'(cycle);
      ack_q = tb_top.phy_update_ack;
      if (ctrl_due >= 0 && !tb_top.ctrl_update_req) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_SRE) quiesce_sres++;
          if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_REFAB) ctrl_refabs[pc]++;
          if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_REFPB) ctrl_refpbs[pc]++;
        end
      end
      if (bank_forced_now()) forced_seen = longint'(cycle);
      if (ctrl_due >= 0 && ctrl_due_clear && forced_seen > ctrl_due) ctrl_forced_after = 1'b1;
      if (ctrl_due < 0 && ctrl_counting && ctrl_interval != 0 && ctrl_count >= ctrl_interval &&
          !tb_top.ctrl_update_req) begin
        ctrl_due_after(longint'(cycle));
      end
      if (ctrl_due >= 0 && !tb_top.ctrl_update_req && (tb_top.phy_update_req || tb_top.phy_update_ack)) begin
        ctrl_phy_wait = 1'b1;
      end else if (ctrl_phy_wait && !tb_top.ctrl_update_req) begin
        ctrl_phy_wait = 1'b0;
        ctrl_moved = 1'b1;
        ctrl_due_after(longint'(cycle));
      end
      if (tb_top.ctrl_update_req && !ctrl_request_q && ctrl_check && ctrl_due >= 0) begin
        automatic int latency = int'(longint'(cycle) - ctrl_due);
        ctrl_checked++;
        if (ctrl_moved) ctrl_phy_waits++;
        if (latency > ctrl_latency_max) ctrl_latency_max = latency;
        for (int pc = 0; pc < NUM_PC; pc++)
          if (ctrl_refabs[pc] + ctrl_refpbs[pc] > ctrl_refresh_max) ctrl_refresh_max = ctrl_refabs[pc] + ctrl_refpbs[pc];
        if (ctrl_due_clear) begin
          ctrl_clear_checked++;
          if (ctrl_forced_after) ctrl_clear_forced++;
          if (latency > ACK_BASE + START_CLOCKS)
            case_error($sformatf("ctrl_update_req %0d clocks after the update fell due with no bank forced, bound %0d%s",
                                 latency, ACK_BASE + START_CLOCKS, ctrl_forced_after ? ", a bank turned forced meanwhile" : ""));
        end
        tb_top.u_phy.check_update_bound("ctrl_update_req", latency);
      end
      if (!tb_top.ctrl_update_req && ctrl_request_q) begin
        ctrl_count = 0;
        ctrl_due = -1;
        ctrl_phy_wait = 1'b0;
        ctrl_moved = 1'b0;
      end
      ctrl_request_q = tb_top.ctrl_update_req;
    end
  end

  function automatic bit signal_value(input int index);
    case (index)
      0: return tb_top.phy_update_req;
      1: return tb_top.phy_update_ack;
      2: return tb_top.ctrl_update_req;
      3: return tb_top.ctrl_update_ack;
      4: return in_self_refresh[0];
      default: return in_self_refresh[1];
    endcase
  endfunction

  // Everything that can be checked before the run: operations, argument
  // counts, expression and pattern syntax, and block nesting.
  function automatic bit check_line(input int n, input string words[$], inout int stack[$]);
    string op = words[0];
    int ok = arity_ok(op, words.size() - 1);
    logic [127:0] lanes;
    if (ok < 0) begin
      fail("case", $sformatf("%s.case line %0d: unknown operation '%s'", case_name, line_number[n], op));
      return 0;
    end
    if (ok == 0) begin
      fail("case", $sformatf("%s.case line %0d: wrong number of arguments for '%s'", case_name, line_number[n], op));
      return 0;
    end
    for (int i = 1; i < words.size(); i++) begin
      bit plain = 0;
      if ((op == "let" || op == "addr" || op == "draw" || op == "service") && i == 1) plain = 1;
      if (op == "aw" && i == 6) plain = 1;
      if ((op == "within" && i == 2) || (op == "wait_columns" && i == 2)) plain = 1;
      if ((op == "wait_signal" && i == 1) || (op == "wait_row" && i == 2)) plain = 1;
      if (plain) continue;
      if (!expression_syntax(words[i])) begin
        fail("case", $sformatf("%s.case line %0d: bad expression '%s'", case_name, line_number[n], words[i]));
        return 0;
      end
    end
    if (op == "aw" && !strobe_pattern(words[6], lanes)) begin
      fail("case", $sformatf("%s.case line %0d: bad strobe pattern '%s'", case_name, line_number[n], words[6]));
      return 0;
    end
    if ((op == "within" || op == "wait_columns") && words[2] != "rd" && words[2] != "wr") begin
      fail("case", $sformatf("%s.case line %0d: expected rd or wr, found '%s'", case_name, line_number[n], words[2]));
      return 0;
    end
    if (op == "wait_signal" && signal_index(words[1]) < 0) begin
      fail("case", $sformatf("%s.case line %0d: unknown signal '%s'", case_name, line_number[n], words[1]));
      return 0;
    end
    if (op == "wait_row" && row_command_code(words[2]) < 0) begin
      fail("case", $sformatf("%s.case line %0d: unknown row command '%s'", case_name, line_number[n], words[2]));
      return 0;
    end
    if ((op == "let" || op == "addr" || op == "draw" || op == "service") &&
        (words[1].getc(0) >= "0" && words[1].getc(0) <= "9")) begin
      fail("case", $sformatf("%s.case line %0d: bad symbol name '%s'", case_name, line_number[n], words[1]));
      return 0;
    end
    if (stack.size() > 0 && op != "end") begin
      string outer[$];
      split(lines[stack[$]], outer);
      if (outer[0] == "same_clock" && op != "aw" && op != "ar") begin
        fail("case", $sformatf("%s.case line %0d: only aw and ar may sit in a same_clock group", case_name,
                               line_number[n]));
        return 0;
      end
    end
    if (op == "repeat" || op == "same_clock" || op == "background") begin
      stack.push_back(n);
    end else if (op == "end") begin
      if (stack.size() == 0) begin
        fail("case", $sformatf("%s.case line %0d: end without a block", case_name, line_number[n]));
        return 0;
      end
      block_end[n] = stack[$];
      block_end[stack[$]] = n;
      void'(stack.pop_back());
    end
    return 1;
  endfunction

  function automatic bit load_case();
    int fd, n;
    string text, words[$];
    int stack[$];
    bit good = 1;
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      fail("case", {"cannot open case file ", case_path});
      return 0;
    end
    n = 0;
    while (!$feof(fd)) begin
      int hash;
      text = "";
      if ($fgets(text, fd) == 0) break;
      n++;
      hash = -1;
      for (int i = 0; i < text.len(); i++)
        if (text.getc(i) == "#") begin
          hash = i;
          break;
        end
      if (hash == 0) text = "";
      else if (hash > 0) text = text.substr(0, hash - 1);
      split(text, words);
      if (words.size() == 0) continue;
      text = words[0];
      for (int i = 1; i < words.size(); i++) text = {text, " ", words[i]};
      lines.push_back(text);
      line_number.push_back(n);
      block_end.push_back(-1);
    end
    $fclose(fd);
    if (lines.size() == 0) begin
      fail("case", {"case file ", case_path, " holds no operation"});
      return 0;
    end
    for (int i = 0; i < lines.size() && good; i++) begin
      split(lines[i], words);
      good = check_line(i, words, stack);
    end
    if (good && stack.size() > 0) begin
      fail("case", $sformatf("%s.case line %0d: block not closed by end", case_name, line_number[stack[$]]));
      good = 0;
    end
    return good;
  endfunction

  // OPERATIONS
  task automatic clocks(input longint n);
    repeat (n) @(posedge tb_top.clk);
  endtask

  function automatic longint value_of(input string text, input longint index);
    longint v;
    if (!evaluate(text, index, v)) begin
      case_error($sformatf("cannot evaluate '%s'", text));
      aborted = 1;
      return 0;
    end
    return v;
  endfunction

  function automatic bit idle();
    return tb_top.u_axi.pending() == 0 && rsd_model_reads_outstanding() == 0 && rsd_model_writes_outstanding() == 0;
  endfunction

  task automatic wait_idle(input longint timeout, input string what);
    longint waited = 0;
    while (!idle() && waited < timeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    if (!idle()) begin
      case_error($sformatf("%s: not done after %0d clocks, %0d queued, %0d reads and %0d writes outstanding", what,
                           timeout, tb_top.u_axi.pending(), rsd_model_reads_outstanding(),
                           rsd_model_writes_outstanding()));
      aborted = 1;
    end
  endtask

  task automatic apb_write(input logic [31:0] offset, input logic [31:0] value, input bit expect_error);
    bit slverr;
    tb_top.u_apb.apb_write(12'(offset), value, 4'hf, slverr);
    if (slverr != expect_error)
      case_error($sformatf("APB write 0x%03x = %08x: PSLVERR %0d, expected %0d", offset, value, slverr, expect_error));
  endtask

  task automatic apb_read(input logic [31:0] offset, output logic [31:0] value);
    bit slverr;
    tb_top.u_apb.apb_read(12'(offset), value, slverr);
    if (slverr) case_error($sformatf("APB read 0x%03x: PSLVERR", offset));
  endtask

  // The sensor rate follows the specification's thresholds with 2 C of
  // hysteresis on the way down, and the device model ticks at that rate.
  int rate = 1;

  task automatic set_temperature(input int celsius);
    int next = rate;
    if (celsius >= 95) next = 4;
    else if (celsius >= 85 && rate < 2) next = 2;
    else if (rate == 4 && celsius < 93) next = (celsius >= 83) ? 2 : 1;
    else if (rate == 2 && celsius < 83) next = 1;
    tb_top.temperature = 8'(celsius);
    if (next != rate) tb_top.u_phy.set_refresh_rate(next);
    rate = next;
  endtask

  task automatic init_controller();
    logic [31:0] data;
    int waited = 0;
    apb_read(REG_CTRL, data);
    apb_write(REG_CTRL, data | (32'd1 << CTRL_INIT_START), 0);
    do begin
      apb_read(REG_STATUS, data);
      waited += 2;
    end while (!data[STATUS_READY] && waited < READY_TIMEOUT);
    if (!data[STATUS_READY]) begin
      case_error($sformatf("READY not set %0d clocks after INIT_START", READY_TIMEOUT));
      aborted = 1;
    end
  endtask

  // Asynchronous reset between clock edges. What was in flight is forgotten.
  task automatic reset_controller(input int held);
    #(CLOCK_PS / 4);
    tb_top.rst_n = 1'b0;
    tb_top.u_axi.flush();
    forget_reads();
    rsd_model_reset(longint'(tb_top.u_scoreboard.clock_count));
    repeat (held) @(posedge tb_top.clk);
    @(negedge tb_top.clk);
    tb_top.rst_n = 1'b1;
  endtask

  task automatic push_write(input string words[$], input longint index);
    logic [1023:0] data[$];
    logic [127:0] strb[$];
    logic [127:0] pattern, lanes;
    logic [1023:0] beat;
    longint id, address, len, size, burst, seed;
    id = value_of(words[1], index);
    address = value_of(words[2], index);
    len = value_of(words[3], index);
    size = value_of(words[4], index);
    burst = value_of(words[5], index);
    seed = value_of(words[7], index);
    void'(strobe_pattern(words[6], pattern));
    for (int k = 0; k <= int'(len); k++) begin
      for (int word = 0; word < 32; word++) beat[word*32+:32] = payload_word(seed, k, word);
      lanes = tb_top.u_axi.lane_mask(32'(address), int'(len), int'(size), int'(burst), k);
      data.push_back(beat);
      strb.push_back(lanes & pattern);
    end
    tb_top.u_axi.write(8'(id), 32'(address), int'(len), int'(size), int'(burst), data, strb);
  endtask

  task automatic push_read(input string words[$], input longint index);
    longint id, address, len, size, burst;
    id = value_of(words[1], index);
    address = value_of(words[2], index);
    len = value_of(words[3], index);
    size = value_of(words[4], index);
    burst = value_of(words[5], index);
    limits_pushed.push_back(read_limit);
    tb_top.u_axi.read(8'(id), 32'(address), int'(len), int'(size), int'(burst));
  endtask

  // The group waits for idle request channels and enters its requests
  // between clock edges, so every channel presents its first request at the
  // same edge.
  task automatic same_clock(input int first, input int last, input longint index);
    string words[$];
    bit has_aw = 0, has_ar = 0;
    int waited = 0;
    while (group_busy) @(posedge tb_top.clk);
    group_busy = 1;
    while ((tb_top.u_axi.aw_queue.size() > 0 || tb_top.u_axi.w_queue.size() > 0 || tb_top.u_axi.ar_queue.size() > 0)
           && waited < DEFAULT_TIMEOUT) begin
      @(posedge tb_top.clk);
      waited++;
    end
    @(negedge tb_top.clk);
    for (int n = first; n <= last; n++) begin
      split(lines[n], words);
      if (words[0] == "aw") begin
        push_write(words, index);
        has_aw = 1;
      end else if (words[0] == "ar") begin
        push_read(words, index);
        has_ar = 1;
      end
    end
    @(negedge tb_top.clk);
    if ((has_aw && !(tb_top.s_axi_awvalid && tb_top.s_axi_wvalid)) || (has_ar && !tb_top.s_axi_arvalid))
      case_error("same_clock group not presented in one clock");
    group_busy = 0;
  endtask

  task automatic update_train(input int count, input int total, input int gap);
    int held;
    @(posedge tb_top.clk);
    for (int k = 0; k < count; k++) begin
      tb_top.u_phy.phy_update_req <= 1'b1;
      held = 0;
      do begin
        @(posedge tb_top.clk);
        held++;
      end while (!tb_top.phy_update_ack && held <= UPDATE_ACK_LIMIT + 4);
      if (!tb_top.phy_update_ack) case_error($sformatf("update %0d of the train never acknowledged", k));
      while (held < total) begin
        @(posedge tb_top.clk);
        held++;
      end
      tb_top.u_phy.phy_update_req <= 1'b0;
      repeat (gap) @(posedge tb_top.clk);
    end
  endtask

  task automatic check_errors(input logic [31:0] allowed);
    logic [31:0] data;
    apb_read(REG_ERROR, data);
    @(negedge tb_top.clk);
    if (error_mismatch(data, 32'h0, ~allowed) != 0)
      case_error($sformatf("ERROR register %08x, allowed bits %08x, AGE_BOUND from the age model %0d", data, allowed,
                           rsd_age_bound_expected()));
  endtask

  task automatic exec_op(input string words[$], input longint index);
    string op = words[0];
    longint a, b, c, d, e;
    logic [31:0] data;
    case (op)
      "init": init_controller();
      "reset": reset_controller(int'(value_of(words[1], index)));
      "temperature": set_temperature(int'(value_of(words[1], index)));
      "apb_write": apb_write(32'(value_of(words[1], index)), 32'(value_of(words[2], index)), 0);
      "apb_write_error": apb_write(32'(value_of(words[1], index)), 32'(value_of(words[2], index)), 1);
      "apb_expect": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        c = (words.size() > 3) ? value_of(words[3], index) : 32'hffff_ffff;
        apb_read(32'(a), data);
        if ((data & 32'(c)) != (32'(b) & 32'(c)))
          case_error($sformatf("register 0x%03x reads %08x, expected %08x under mask %08x", a, data, b, c));
      end
      "apb_at_least": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        apb_read(32'(a), data);
        if (longint'(data) < b) case_error($sformatf("register 0x%03x reads %0d, expected at least %0d", a, data, b));
        else note("case", $sformatf("%s register 0x%03x reads %0d", where(), a, data));
      end
      "aw": begin
        while (group_busy) @(posedge tb_top.clk);
        push_write(words, index);
      end
      "ar": begin
        while (group_busy) @(posedge tb_top.clk);
        push_read(words, index);
      end
      "wait": clocks(value_of(words[1], index));
      "rready": tb_top.u_axi.hold_r = (value_of(words[1], index) == 0);
      "bready": tb_top.u_axi.hold_b = (value_of(words[1], index) == 0);
      "barrier": wait_idle((words.size() > 1) ? value_of(words[1], index) : DEFAULT_TIMEOUT, "barrier");
      "expect_no_hang": wait_idle(value_of(words[1], index), "hang");
      "let": symbols[words[1]] = value_of(words[2], index);
      "addr": begin
        symbols[words[1]] = longint'(chunk_address(
            int'(value_of(words[2], index)),
            int'(value_of(words[3], index)),
            int'(value_of(words[4], index)),
            int'(value_of(words[5], index)),
            int'(value_of(words[6], index)),
            int'(value_of(words[7], index))
        ));
      end
      "throttle_reads": begin
        a = value_of(words[1], index);
        while (tb_top.u_axi.ar_queue.size() + rsd_model_reads_outstanding() >= a) @(posedge tb_top.clk);
      end
      "throttle_writes": begin
        a = value_of(words[1], index);
        while (tb_top.u_axi.aw_queue.size() + rsd_model_writes_outstanding() >= a) @(posedge tb_top.clk);
      end
      "irq_check": begin
        irq_armed = value_of(words[1], index) != 0;
        irq_seen = 1'b0;
      end
      // Off, it fails unless some ACT was followed by a column of its bank
      "act_served_check": begin
        if (value_of(words[1], index) != 0) begin
          act_check_clear();
          act_armed = 1'b1;
        end else begin
          act_armed = 1'b0;
          if (acts_served == 0) case_error("no ACT followed by a column of its bank was checked");
          else
            note("case", $sformatf("%s %0d ACTs followed by a column of their bank, %0d closed first for refresh, %0d closed first for no refresh",
                                   where(), acts_served, pres_refresh, acts_closed));
        end
      end
      "read_limit": read_limit = int'(value_of(words[1], index));
      "no_accept": begin
        longint unsigned ar = tb_top.u_axi.ar_count, aw = tb_top.u_axi.aw_count, w = tb_top.u_axi.w_count;
        clocks(value_of(words[1], index));
        if (tb_top.u_axi.ar_count != ar || tb_top.u_axi.aw_count != aw || tb_top.u_axi.w_count != w)
          case_error($sformatf("AXI accepted %0d AR, %0d AW and %0d W while it must not", tb_top.u_axi.ar_count - ar,
                               tb_top.u_axi.aw_count - aw, tb_top.u_axi.w_count - w));
      end
      "count_reset": clear_counts();
      "expect_columns": begin
        a = value_of(words[1], index);
        b = longint'(count_of(0, 32'(a)));
        c = longint'(count_of(1, 32'(a)));
        if (b < value_of(words[2], index) || b > value_of(words[3], index) || c < value_of(words[4], index)
            || c > value_of(words[5], index))
          case_error($sformatf("column of %08x saw %0d RD and %0d WR, expected RD %s to %s and WR %s to %s", a, b, c,
                               words[2], words[3], words[4], words[5]));
      end
      "wait_columns": begin
        longint waited = 0;
        bit write = (words[2] == "wr");
        a = value_of(words[1], index);
        b = value_of(words[3], index);
        c = value_of(words[4], index);
        while (longint'(count_of(write, 32'(a))) < b && waited < c) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (longint'(count_of(write, 32'(a))) < b)
          case_error($sformatf("column of %08x saw %0d %s within %0d clocks, expected %0d", a,
                               count_of(write, 32'(a)), words[2], c, b));
      end
      "within": begin
        longint waited = 0;
        longint unsigned count_before;
        bit write = (words[2] == "wr");
        a = value_of(words[1], index);
        b = value_of(words[3], index);
        count_before = count_of(write, 32'(b));
        while (count_of(write, 32'(b)) == count_before && waited < a) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (count_of(write, 32'(b)) == count_before)
          case_error($sformatf("no %s to the column of %08x within %0d clocks", words[2], b, a));
        else note("case", $sformatf("%s %s to the column of %08x after %0d clocks", where(), words[2], b, waited));
      end
      // The next ACT of the row of the first address comes before the next ACT
      // of the row of the second, and within the limit.
      "act_order": begin
        longint waited = 0;
        longint unsigned first_before, second_before;
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        c = value_of(words[3], index);
        first_before = acts_of(32'(a));
        second_before = acts_of(32'(b));
        while (acts_of(32'(a)) == first_before && acts_of(32'(b)) == second_before && waited < c) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (acts_of(32'(b)) != second_before)
          case_error($sformatf("ACT to the row of %08x went out after %0d clocks, before the ACT to the row of %08x",
                               b, waited, a));
        else if (acts_of(32'(a)) == first_before)
          case_error($sformatf("no ACT to the row of %08x within %0d clocks", a, c));
        else note("case", $sformatf("%s ACT to the row of %08x first, after %0d clocks", where(), a, waited));
      end
      "expect_refreshes": begin
        int pc, bank, row, col;
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        decode(32'(a), pc, bank, row, col);
        if (refpb_count[pc][bank] + refab_count[pc] < b)
          case_error($sformatf("PC%0d bank %0d saw %0d REFpb and %0d REFab, expected at least %0d in all", pc, bank,
                               refpb_count[pc][bank], refab_count[pc], b));
        else
          note("case", $sformatf("%s PC%0d bank %0d saw %0d REFpb and %0d REFab", where(), pc, bank,
                                 refpb_count[pc][bank], refab_count[pc]));
      end
      "expect_debt": begin
        int pc, bank, row, col, debt;
        a = value_of(words[1], index);
        decode(32'(a), pc, bank, row, col);
        debt = tb_top.u_phy.refresh_debt(pc, bank);
        if (debt < value_of(words[2], index) || debt > value_of(words[3], index))
          case_error($sformatf("PC%0d bank %0d has refresh debt %0d in the device model, expected %s to %s", pc, bank,
                               debt, words[2], words[3]));
        else note("case", $sformatf("%s PC%0d bank %0d has refresh debt %0d", where(), pc, bank, debt));
      end
      "phy_update": tb_top.u_phy.phy_update(int'(value_of(words[1], index)), int'(value_of(words[2], index)));
      "phy_update_train":
      update_train(int'(value_of(words[1], index)), int'(value_of(words[2], index)),
                   int'(value_of(words[3], index)));
      "join": begin
        longint waited = 0;
        a = (words.size() > 1) ? value_of(words[1], index) : DEFAULT_TIMEOUT;
        while (background_active > 0 && waited < a) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (background_active > 0) begin
          case_error($sformatf("%0d background blocks still running after %0d clocks", background_active, a));
          aborted = 1;
        end
      end
      "check_errors": check_errors((words.size() > 1) ? 32'(value_of(words[1], index)) : 32'h0);
      "draw", "service", "bready_pct", "rready_pct", "throttle_requests", "hot_blocks", "hot_request":
      traffic_op(words, index);
      // Timing register n in slots, which the device models then check at that count
      "timing": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        apb_write(32'h040 + 32'(4 * a), 32'(b), 0);
        tb_top.u_phy.g_pc[0].u_dev.device.set_timing(int'(a), int'(b));
        tb_top.u_phy.g_pc[1].u_dev.device.set_timing(int'(a), int'(b));
      end
      "debt_check": tb_top.u_phy.set_refresh_check(value_of(words[1], index) != 0);
      // A second word other than 0 lets the PHY hold the update past 1 us
      "ctrl_update_delay": begin
        tb_top.u_phy.ctrl_update_delay = int'(value_of(words[1], index));
        tb_top.u_phy.ctrl_update_long = (words.size() > 2) ? (value_of(words[2], index) != 0) : 1'b0;
      end
      // Until the device model's next refresh tick of PC0 is the given number of clocks away
      "wait_tick": begin
        longint waited = 0;
        a = value_of(words[1], index);
        while (tb_top.u_phy.g_pc[0].u_dev.device.clocks_to_tick($time) != a && waited < 100000) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (waited >= 100000) begin
          case_error($sformatf("no refresh tick %0d clocks ahead within %0d clocks", a, waited));
          aborted = 1;
        end
      end
      "wait_signal": begin
        longint waited = 0;
        int signal = signal_index(words[1]);
        bit level = value_of(words[2], index) != 0;
        a = value_of(words[3], index);
        while (signal_value(signal) != level && waited < a) begin
          @(posedge tb_top.clk);
          #1;
          waited++;
        end
        if (signal_value(signal) != level) begin
          case_error($sformatf("%s not %0d within %0d clocks", words[1], level, a));
          aborted = 1;
        end
      end
      "wait_row": begin
        longint waited = 0;
        bit seen = 0;
        int pc = int'(value_of(words[1], index));
        int cmd = row_command_code(words[2]);
        a = value_of(words[3], index);
        while (!seen && waited < a) begin
          @(posedge tb_top.clk);
          seen = tb_top.rst_n && tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == cmd;
          waited++;
        end
        if (!seen) begin
          case_error($sformatf("no %s on PC%0d within %0d clocks", words[2], pc, a));
          aborted = 1;
        end
      end
      // Some quiesce checked since ctrl_update_check 1 held at least this many refresh commands of one PC,
      // and at most the second number
      "expect_forced_in_quiesce": begin
        a = value_of(words[1], index);
        if (ctrl_clear_forced < a)
          case_error($sformatf("%0d controller updates fell due with no bank forced and met a forced bank before ctrl_update_req, expected at least %0d",
                               ctrl_clear_forced, a));
      end
      // At least this many controller updates checked since ctrl_update_check 1 waited for a PHY update
      "expect_phy_waits": begin
        a = value_of(words[1], index);
        if (ctrl_phy_waits < a)
          case_error($sformatf("%0d controller updates waited for a PHY update, expected at least %0d", ctrl_phy_waits, a));
      end
      "expect_quiesce_refresh": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        if (ctrl_refresh_max < a || ctrl_refresh_max > b)
          case_error($sformatf("the busiest controller update quiesce held %0d refresh commands of one PC, expected %0d to %0d",
                               ctrl_refresh_max, a, b));
        else note("case", $sformatf("%s busiest quiesce held %0d refresh commands of one PC", where(), ctrl_refresh_max));
      end
      "ctrl_update_check": begin
        if (value_of(words[1], index) != 0) begin
          ctrl_check = 1'b1;
          ctrl_checked = 0;
          ctrl_latency_max = 0;
          ctrl_refresh_max = 0;
          ctrl_clear_checked = 0;
          ctrl_clear_forced = 0;
          ctrl_phy_waits = 0;
        end else begin
          ctrl_check = 1'b0;
          if (ctrl_checked == 0) case_error("no controller update was checked against the acknowledge bound");
          else
            note("case", $sformatf("%s %0d controller updates checked, longest quiesce %0d clocks, %0d fell due with no bank forced (%0d met a forced bank later), %0d waited for a PHY update",
                                   where(), ctrl_checked, ctrl_latency_max, ctrl_clear_checked, ctrl_clear_forced, ctrl_phy_waits));
        end
      end
      "expect_checked": begin
        a = value_of(words[1], index);
        if (rsd_model_checked_bytes() < a)
          case_error($sformatf("only %0d read bytes checked, expected at least %0d", rsd_model_checked_bytes(), a));
      end
      "sensor", "expect_refresh_spacing", "debt_limit_rounds", "forget_debt", "device_timing",
          "expect_owed_at_update":
      refresh_op(words, index);
      // Requests whose wait the age checker held against the cap, and the longest such wait, over the run
      "expect_age_checked": begin
        a = 0;
        for (int pc = 0; pc < NUM_PC; pc++) a += rsd_age_served(pc, 0) + rsd_age_served(pc, 1);
        b = value_of(words[1], index);
        if (a < b) case_error($sformatf("%0d waits checked against the age cap, expected at least %0d", a, b));
        else note("case", $sformatf("%s %0d waits checked against the age cap", where(), a));
      end
      "expect_age_wait": begin
        a = 0;
        for (int pc = 0; pc < NUM_PC; pc++)
          for (int write = 0; write < 2; write++) if (rsd_age_wait_max(pc, write) > a) a = rsd_age_wait_max(pc, write);
        b = value_of(words[1], index);
        if (a < b) case_error($sformatf("longest checked wait %0d clocks, expected at least %0d", a, b));
        else note("case", $sformatf("%s longest checked wait %0d clocks", where(), a));
      end
      default: begin
        case_error({"operation '", op, "' cannot run here"});
        aborted = 1;
      end
    endcase
  endtask

  // DRAWN TRAFFIC
  // Values drawn from the case's own generator, seeded from +SEED, so a case
  // line replays exactly whatever the other processes draw.
  import "DPI-C" function longint rsd_age_service_time();

  localparam int INCR_BURST = 1;

  longint unsigned draw_state = 0;
  logic [31:0] hot_block[$];  // 128-byte blocks of hot_request

  function automatic longint draw_between(input longint low, input longint high);
    if (draw_state == 0) begin
      int seed = 1;
      void'($value$plusargs("SEED=%d", seed));
      draw_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
      if (draw_state == 0) draw_state = 1;
    end
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    if (high <= low) return low;
    return low + longint'(draw_state % 64'(high - low + 1));
  endfunction

  // One burst of 1 to 16 beats from a hot block, INCR and inside its 4 KB page. A partial write keeps each
  // byte lane with an even chance, and a narrow burst has a size below the bus width.
  task automatic hot_burst(input int ids, input int read_pct, input int partial_pct, input int narrow_pct);
    logic [1023:0] data[$];
    logic [127:0] strb[$];
    logic [31:0] address;
    int pick, id, len, size, room;
    bit partial;
    longint offset, seed;
    pick = int'(draw_between(0, hot_block.size() - 1));
    address = hot_block[pick];
    id = int'(draw_between(0, ids - 1));
    size = 7;
    if (draw_between(0, 99) < narrow_pct) size = int'(draw_between(0, 6));
    offset = draw_between(0, 127);
    address += 32'(offset) & ~((32'd1 << size) - 1);
    len = int'(draw_between(0, 15));
    room = (4096 - int'(address[11:0])) >> size;
    if (len > room - 1) len = room - 1;
    if (draw_between(0, 99) < read_pct) begin
      limits_pushed.push_back(read_limit);
      tb_top.u_axi.read(8'(id), address, len, size, INCR_BURST);
      return;
    end
    partial = draw_between(0, 99) < partial_pct;
    seed = draw_between(1, 64'h7fff_ffff);
    for (int k = 0; k <= len; k++) begin
      logic [1023:0] beat;
      logic [127:0] lanes;
      for (int word = 0; word < 32; word++) beat[word*32+:32] = payload_word(seed, k, word);
      lanes = tb_top.u_axi.lane_mask(address, len, size, INCR_BURST, k);
      if (partial)
        for (int lane = 0; lane < 128; lane++) begin
          longint keep = draw_between(0, 1);
          if (keep == 0) lanes[lane] = 1'b0;
        end
      data.push_back(beat);
      strb.push_back(lanes);
    end
    tb_top.u_axi.write(8'(id), address, len, size, INCR_BURST, data, strb);
  endtask

  task automatic traffic_op(input string words[$], input longint index);
    string op = words[0];
    longint a, b, c;
    case (op)
      "draw": begin
        a = value_of(words[2], index);
        b = value_of(words[3], index);
        symbols[words[1]] = draw_between(a, b);
      end
      // S as the age checker works it from the registers written so far, with the specification's formula
      "service": symbols[words[1]] = rsd_age_service_time();
      "bready_pct": tb_top.u_axi.b_ready_pct = int'(value_of(words[1], index));
      "rready_pct": tb_top.u_axi.r_ready_pct = int'(value_of(words[1], index));
      "throttle_requests": begin
        a = value_of(words[1], index);
        while (tb_top.u_axi.pending() + rsd_model_reads_outstanding() + rsd_model_writes_outstanding() >= a)
          @(posedge tb_top.clk);
      end
      "hot_blocks": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        c = value_of(words[3], index);
        hot_block.delete();
        while (hot_block.size() < a) begin
          longint offset = draw_between(0, c - 1);
          logic [31:0] block = 32'(b + (offset & ~longint'(127)));
          bit seen = 0;
          foreach (hot_block[k]) if (hot_block[k] == block) seen = 1;
          if (!seen) hot_block.push_back(block);
        end
      end
      "hot_request": begin
        if (hot_block.size() == 0) begin
          case_error("hot_request before hot_blocks");
          aborted = 1;
          return;
        end
        while (group_busy) @(posedge tb_top.clk);
        hot_burst(int'(value_of(words[1], index)), int'(value_of(words[2], index)), int'(value_of(words[3], index)),
                  int'(value_of(words[4], index)));
      end
      default: ;
    endcase
  endtask

  // REFRESH SPACING AND DEBT LIMIT
  // The clock of each bank's last REFpb and the gap to the one before, and while a debt round runs the
  // first clock from the round's window on in which a debt of the device models is outside -8 to +8.
  localparam int DEBT_LIMIT = 8;
  localparam int DEBT_SETTLE = 16;  // clocks kept clear at either end of a round's window
  localparam logic [31:0] ERROR_DEBT_LIMIT = 32'h2;

  longint refpb_clock[NUM_PC][64];
  longint refpb_gap[NUM_PC][64];
  longint unsigned refpb_seen[NUM_PC][64];
  bit debt_watch = 1'b0;
  longint debt_window = 0;  // first clock of the round's window
  longint debt_out_first = -1;
  int debt_out_worst = 0;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (tb_top.phy_row_valid[pc] && int'(tb_top.phy_row_cmd[pc*3+:3]) == CMD_REFPB) begin
          automatic int bank = int'({tb_top.phy_row_sid[pc*2+:2], tb_top.phy_row_bg[pc*2+:2], tb_top.phy_row_ba[pc*2+:2]});
          if (refpb_seen[pc][bank] > 0) refpb_gap[pc][bank] = longint'(cycle) - refpb_clock[pc][bank];
          refpb_clock[pc][bank] = longint'(cycle);
          refpb_seen[pc][bank]++;
        end
      end
      if (debt_watch && longint'(cycle) >= debt_window) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            automatic int debt = tb_top.u_phy.refresh_debt(pc, bank);
            if (debt > DEBT_LIMIT || debt < -DEBT_LIMIT) begin
              if (debt_out_first < 0) debt_out_first = longint'(cycle);
              if (debt > debt_out_worst || -debt > debt_out_worst) debt_out_worst = (debt < 0) ? -debt : debt;
            end
          end
        end
      end
    end
  end

  // Clears DEBT_LIMIT, waits a period and reads ERROR, once per round. A debt of the device models outside
  // -8 to +8 in the round's window must leave the bit set.
  task automatic debt_limit_rounds(input int rounds, input int period);
    logic [31:0] data;
    int out_rounds = 0;
    for (int round = 0; round < rounds && !aborted; round++) begin
      apb_write(REG_ERROR, ERROR_DEBT_LIMIT, 0);
      debt_window = longint'(cycle) + DEBT_SETTLE;
      debt_out_first = -1;
      debt_out_worst = 0;
      debt_watch = 1'b1;
      clocks(period);
      apb_read(REG_ERROR, data);
      debt_watch = 1'b0;
      if (debt_out_first >= 0 && debt_out_first <= longint'(cycle) - DEBT_SETTLE) begin
        out_rounds++;
        if ((data & ERROR_DEBT_LIMIT) == 0)
          case_error($sformatf("DEBT_LIMIT reads clear at clock %0d, a debt reached %0d from clock %0d on",
                               cycle, debt_out_worst, debt_out_first));
      end
    end
    if (out_rounds == 0) case_error("no debt left -8 to +8 in any round");
    else note("case", $sformatf("%s %0d of %0d rounds had a debt outside -8 to +8", where(), out_rounds, rounds));
  endtask

  task automatic refresh_op(input string words[$], input longint index);
    string op = words[0];
    longint a, b, c, d;
    case (op)
      // Sensor value and the rate that the specification gives for it under the programmed TEMP
      "sensor": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        tb_top.temperature = 8'(a);
        if (int'(b) != rate) tb_top.u_phy.set_refresh_rate(int'(b));
        rate = int'(b);
      end
      // The next count REFpbs to the bank of an address each follow the one before by the given clocks
      "expect_refresh_spacing": begin
        int pc, bank, row, col;
        longint unsigned first;
        longint waited = 0;
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        c = value_of(words[3], index);
        d = value_of(words[4], index);
        decode(32'(a), pc, bank, row, col);
        first = refpb_seen[pc][bank];
        while (refpb_seen[pc][bank] < first + longint'(d) + 1 && waited < (d + 2) * b + 1000) begin
          longint unsigned seen = refpb_seen[pc][bank];
          @(posedge tb_top.clk);
          #1;
          waited++;
          if (refpb_seen[pc][bank] != seen && refpb_seen[pc][bank] > first + 1) begin
            if (refpb_gap[pc][bank] < b - c || refpb_gap[pc][bank] > b + c)
              case_error($sformatf("PC%0d bank %0d REFpb %0d clocks after the one before, expected %0d to %0d", pc,
                                   bank, refpb_gap[pc][bank], b - c, b + c));
            else note("case", $sformatf("%s PC%0d bank %0d REFpb %0d clocks after the one before", where(), pc, bank,
                                        refpb_gap[pc][bank]));
          end
        end
        if (refpb_seen[pc][bank] < first + longint'(d) + 1)
          case_error($sformatf("PC%0d bank %0d took %0d REFpb in %0d clocks, expected %0d", pc, bank,
                               refpb_seen[pc][bank] - first, waited, d + 1));
      end
      "debt_limit_rounds": debt_limit_rounds(int'(value_of(words[1], index)), int'(value_of(words[2], index)));
      // After a reset that follows a run with refresh behind on purpose
      "forget_debt": begin
        tb_top.u_phy.g_pc[0].u_dev.device.restart_debt();
        tb_top.u_phy.g_pc[1].u_dev.device.restart_debt();
      end
      // Timing register n in slots, handed to the device models alone. The device models tick from
      // phy_init_complete on, so a short tREFI written before INIT_START is handed over at READY.
      "device_timing": begin
        a = value_of(words[1], index);
        b = value_of(words[2], index);
        tb_top.u_phy.g_pc[0].u_dev.device.set_timing(int'(a), int'(b));
        tb_top.u_phy.g_pc[1].u_dev.device.set_timing(int'(a), int'(b));
      end
      // Some PHY update request met a forced bank and at least this many owed banks below the forced level
      // in one PC
      "expect_owed_at_update": begin
        a = value_of(words[1], index);
        if (tb_top.u_phy.update_owed_max < a)
          case_error($sformatf("at most %0d owed banks of one PC met a forced bank at a PHY update request, expected at least %0d",
                               tb_top.u_phy.update_owed_max, a));
        else
          note("case", $sformatf("%s up to %0d owed banks met a forced bank at a PHY update request, %0d unforced REFpb of one PC before an ack, longest ack %0d clocks",
                                 where(), tb_top.u_phy.update_owed_max, tb_top.u_phy.update_unforced_max,
                                 tb_top.u_phy.update_wait_max));
      end
      default: case_error({"operation '", op, "' cannot run here"});
    endcase
  endtask

  // Blocks run with an explicit stack, because the simulator takes no
  // recursive tasks. A background block is handed to the dispatcher.
  task automatic exec_range(input int first, input int last, input longint index);
    frame_t frames[$];
    frame_t frame;
    string words[$];
    int n = first;
    longint current = index;
    while (n <= last && !aborted) begin
      split(lines[n], words);
      current_line = line_number[n];
      if (words[0] == "repeat") begin
        frame.start = n + 1;
        frame.stop = block_end[n];
        frame.count = value_of(words[1], current);
        frame.index = 0;
        if (frame.count <= 0) begin
          n = block_end[n] + 1;
          continue;
        end
        frames.push_back(frame);
        current = 0;
        n++;
      end else if (words[0] == "end") begin
        frame = frames[$];
        if (frame.index + 1 < frame.count) begin
          frame.index++;
          frames[frames.size()-1] = frame;
          current = frame.index;
          n = frame.start;
        end else begin
          void'(frames.pop_back());
          current = (frames.size() > 0) ? frames[$].index : index;
          n++;
        end
      end else if (words[0] == "same_clock") begin
        same_clock(n + 1, block_end[n] - 1, current);
        n = block_end[n] + 1;
      end else if (words[0] == "background") begin
        background_requests.push_back('{first: n + 1, last: block_end[n] - 1, index: current});
        background_active++;
        n = block_end[n] + 1;
      end else begin
        exec_op(words, current);
        n++;
      end
    end
  endtask

  task automatic dispatcher();
    forever begin
      wait (background_requests.size() > 0);
      begin
        block_t request = background_requests.pop_front();
        fork
          begin
            automatic block_t block = request;
            exec_range(block.first, block.last, block.index);
            background_active--;
          end
        join_none
      end
    end
  endtask

  // A watchdog just inside the testbench's own, so that the report names the
  // case line that hung.
  task automatic watchdog();
    wait (cycle + 2 >= tb_top.watchdog_limit);
    fail("case", $sformatf("watchdog expired at %s", where()));
    tb_top.finish_test();
  endtask

  // ENTRY
  function automatic bit owns(input string name);
    return name == "case" || (name.len() > 5 && name.substr(0, 4) == "case_");
  endfunction

  task automatic run(input string name);
    string folder = "dv/tests/cases";
    if (name == "case") begin
      if (!$value$plusargs("CASE=%s", case_name)) begin
        fail("case", "+TEST=case needs +CASE=<name>");
        return;
      end
    end else begin
      case_name = name.substr(5, name.len() - 1);
    end
    void'($value$plusargs("CASE_DIR=%s", folder));
    case_path = {folder, "/", case_name, ".case"};
    symbols["NUM_BANKS"] = NUM_BANKS;
    symbols["QUEUE_DEPTH"] = QUEUE_DEPTH;
    symbols["NUM_SIDS"] = NUM_BANKS / 16;
    symbols["FIXED"] = 0;
    symbols["INCR"] = 1;
    symbols["WRAP"] = 2;
    if (!load_case()) return;
    note("case", $sformatf("case %s: %0d operations from %s", case_name, lines.size(), case_path));

    for (int pc = 0; pc < NUM_PC; pc++) for (int bank = 0; bank < 64; bank++) open_row[pc][bank] = -1;
    clear_counts();
    fork
      dispatcher();
      watchdog();
    join_none
    tb_top.reset_for(8);
    clocks(16);

    exec_range(0, lines.size() - 1, 0);
    if (aborted) return;

    // END OF CASE
    current_line = line_number[lines.size()-1];
    wait_idle(DEFAULT_TIMEOUT, "end of case");
    if (background_active > 0) case_error($sformatf("%0d background blocks still running at the end", background_active));
    check_errors(~ERRORS_NEVER);
    if (rsd_model_checked_bytes() == 0) case_error("no read byte was checked against the model");
    note("case", $sformatf("%0d read bytes checked, %0d with a free order, worst limited read wait %0d clocks",
                           rsd_model_checked_bytes(), rsd_model_free_order_bytes(), worst_read_wait));
    note("case", $sformatf("%0d SRE inside a controller update quiesce, %0d SRX between a PHY update request and its ack, %0d SRE within 4 clocks after an ack dropped",
                           quiesce_sres, update_srxs, held_sres));
  endtask

endmodule
