// Register offsets and fields of the APB register block.
// CONTROL AND STATUS
localparam [11:0] RSD_REG_CTRL = 12'h000;
localparam [11:0] RSD_REG_STATUS = 12'h004;
localparam [11:0] RSD_REG_ERROR = 12'h008;
localparam [11:0] RSD_REG_ERROR_ENABLE = 12'h00c;
localparam [11:0] RSD_REG_DECODE_ADDR = 12'h010;
localparam [11:0] RSD_REG_CONFIG = 12'h014;

// TIMING, LOCKED FROM INIT_START
localparam [11:0] RSD_REG_TIMING_BASE = 12'h040;  // 20 registers in slots
localparam integer RSD_NUM_TIMINGS = 20;

// ADDRESS MAP, LOCKED FROM INIT_START
localparam [11:0] RSD_REG_MASK_BASE = 12'h0a0;  // PC, BG0, BG1, BA0, BA1
localparam integer RSD_NUM_MASKS = 5;

// POLICY
localparam [11:0] RSD_REG_TEMP = 12'h0c0;
localparam [11:0] RSD_REG_SR_IDLE = 12'h0c4;
localparam [11:0] RSD_REG_WATERMARK = 12'h0c8;
localparam [11:0] RSD_REG_AGE_CAP = 12'h0cc;
localparam [11:0] RSD_REG_RMW_RESERVE = 12'h0d0;
localparam [11:0] RSD_REG_UPDATE_INTERVAL = 12'h0d4;
localparam [11:0] RSD_REG_IDLE_CLOSE = 12'h0d8;
localparam [11:0] RSD_REG_INIT_LEN = 12'h0dc;

// INIT TABLE, LOCKED FROM INIT_START
localparam [11:0] RSD_REG_TABLE_BASE = 12'h100;  // 32 entries

// ACTIVITY COUNTERS
localparam [11:0] RSD_REG_COUNTER_BASE = 12'h200;  // PC * 0x40 + 4 * counter
localparam integer RSD_NUM_COUNTERS = 12;

// CTRL FIELDS
localparam integer RSD_CTRL_INIT_START = 0;
localparam integer RSD_CTRL_SR_REQ = 1;
localparam integer RSD_CTRL_POLICY_LSB = 2;
localparam integer RSD_CTRL_COUNTER_CLEAR = 4;

// ERROR FIELDS
localparam integer RSD_ERR_DECODE = 0;
localparam integer RSD_ERR_DEBT = 1;
localparam integer RSD_ERR_AGE = 2;
localparam integer RSD_ERR_UPDATE = 3;
localparam integer RSD_ERR_AGE_BOUND = 4;
localparam integer RSD_NUM_ERRORS = 5;

// SERVICE TIME TERMS, IN CLOCKS
// With urgent entries in both directions the scheduler keeps each direction for its dwell of 31
// clocks and switches in the next, so a window lasts 32 clocks, and the scheduler pipeline leaves
// 30 of them for the commands of one chunk.
localparam integer RSD_MODE_WINDOW = 32;
localparam integer RSD_WINDOW_REACH = 30;
// A window extension lasts at most the column reach of one chunk (tRCD and three column gaps)
// and this many clocks more.
localparam integer RSD_EXTEND_SLACK = 4;
// In a forced burst the next refresh command of a PC reaches the port this many clocks after the
// last one when its bank is ready, and a REFpb that waits for tRREFD comes RSD_REFRESH_PICK_LAG
// clocks after tRREFD ends, because the refresh unit picks from bank flags three stages old.
localparam integer RSD_REFRESH_REQUEST_GAP = 5;
localparam integer RSD_REFRESH_PICK_LAG = 3;
localparam integer RSD_PRECHARGE_MIN_SL = 6;  // slots a closed bank counts as precharging
localparam integer RSD_SERVICE_TICKS_MAX = 32;  // 4x ticks a service time may span

// COUNTER INDEX
localparam integer RSD_CNT_READS = 0;
localparam integer RSD_CNT_WRITES = 1;
localparam integer RSD_CNT_ACT = 2;
localparam integer RSD_CNT_PRE = 3;
localparam integer RSD_CNT_REFPB = 4;
localparam integer RSD_CNT_REFAB = 5;
localparam integer RSD_CNT_ROW_HIT = 6;
localparam integer RSD_CNT_FORWARD = 7;
localparam integer RSD_CNT_MERGE = 8;
localparam integer RSD_CNT_RMW = 9;
localparam integer RSD_CNT_TURNAROUND = 10;
localparam integer RSD_CNT_BUSY_SLOTS = 11;

// RESET VALUES
localparam [7:0] RSD_TEMP_2X_RESET = 8'd85;
localparam [7:0] RSD_TEMP_4X_RESET = 8'd95;
localparam [3:0] RSD_TEMP_HYST_RESET = 4'd2;
localparam integer RSD_AGE_CAP_RESET = 10240;
localparam integer RSD_RMW_RESERVE_RESET = 2;
localparam integer RSD_IDLE_CLOSE_RESET = 64;
localparam integer RSD_INIT_LEN_RESET = 12;

