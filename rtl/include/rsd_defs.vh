// Shared widths, encodings and field layouts of Resende-HBMC.
// AXI PORT
localparam integer RSD_AXI_ADDR_W = 32;
localparam integer RSD_AXI_DATA_W = 1024;
localparam integer RSD_AXI_STRB_W = RSD_AXI_DATA_W / 8;
localparam integer RSD_AXI_LEN_W = 8;
localparam integer RSD_AXI_SIZE_W = 3;
localparam integer RSD_AXI_BURST_W = 2;
localparam integer RSD_AXI_RESP_W = 2;

localparam [RSD_AXI_BURST_W-1:0] RSD_BURST_FIXED = 2'd0;
localparam [RSD_AXI_BURST_W-1:0] RSD_BURST_INCR = 2'd1;
localparam [RSD_AXI_BURST_W-1:0] RSD_BURST_WRAP = 2'd2;

localparam [RSD_AXI_RESP_W-1:0] RSD_RESP_OKAY = 2'd0;
localparam [RSD_AXI_RESP_W-1:0] RSD_RESP_EXOKAY = 2'd1;
localparam [RSD_AXI_RESP_W-1:0] RSD_RESP_SLVERR = 2'd2;
localparam [RSD_AXI_RESP_W-1:0] RSD_RESP_DECERR = 2'd3;

localparam integer RSD_MAX_READS = 128;  // AR handshake to last R beat
localparam integer RSD_MAX_WRITES = 64;  // AW handshake to B

// APB PORT
localparam integer RSD_APB_ADDR_W = 12;
localparam integer RSD_APB_DATA_W = 32;

// DATA GRANULES
localparam integer RSD_COL_BYTES = 32;  // one BL8 burst on a 32-bit pseudo-channel
localparam integer RSD_COL_DATA_W = RSD_COL_BYTES * 8;
localparam integer RSD_CHUNK_COLS = 4;  // 128-byte chunk
localparam integer RSD_CHUNK_BYTES = RSD_COL_BYTES * RSD_CHUNK_COLS;
localparam integer RSD_NUM_PC = 2;

// ADDRESS MAP FIELDS
localparam integer RSD_SID_W = 2;
localparam integer RSD_BG_W = 2;
localparam integer RSD_BA_W = 2;
localparam integer RSD_BANK_W = RSD_SID_W + RSD_BG_W + RSD_BA_W;  // {sid, bg, ba}
localparam integer RSD_COL_W = 5;  // 32 columns of 32 bytes in a 1 KB row
localparam integer RSD_POS_W = 2;  // column position in the chunk
localparam integer RSD_CHUNK_W = RSD_COL_W - RSD_POS_W;  // chunk column, col[4:2]
localparam integer RSD_ROW_W_MAX = 15;
localparam integer RSD_HASH_BITS = 5;  // PC, BG1, BG0, BA1, BA0

localparam integer RSD_ADDR_POS_LSB = 5;  // [6:5]
localparam integer RSD_ADDR_PC_BIT = 7;  // [7]
localparam integer RSD_ADDR_BG_LSB = 8;  // [9:8]
localparam integer RSD_ADDR_CHUNK_LSB = 10;  // [12:10]
localparam integer RSD_ADDR_BA_LSB = 13;  // [14:13]
localparam integer RSD_ADDR_ROW_LSB = 15;  // [29:15]
localparam integer RSD_ADDR_SID_LSB = 30;  // [31:30]

// Reset hash masks rotate consecutive rows across PC, bank group and bank.
localparam [RSD_ROW_W_MAX-1:0] RSD_MASK_PC_RESET = 15'h0421;
localparam [RSD_ROW_W_MAX-1:0] RSD_MASK_BG0_RESET = 15'h0842;
localparam [RSD_ROW_W_MAX-1:0] RSD_MASK_BG1_RESET = 15'h1084;
localparam [RSD_ROW_W_MAX-1:0] RSD_MASK_BA0_RESET = 15'h2108;
localparam [RSD_ROW_W_MAX-1:0] RSD_MASK_BA1_RESET = 15'h4210;

// ROW SLOT COMMANDS
localparam integer RSD_ROW_CMD_W = 3;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_ACT = 3'd0;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_PRE = 3'd1;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_PREA = 3'd2;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_REFPB = 3'd3;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_REFAB = 3'd4;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_MRS = 3'd5;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_SRE = 3'd6;
localparam [RSD_ROW_CMD_W-1:0] RSD_CMD_SRX = 3'd7;

localparam integer RSD_MR_NUM_W = 4;
localparam integer RSD_MR_VALUE_W = 8;

// COLUMN SLOTS
localparam integer RSD_NUM_SLOTS = 2;  // slot 0 at CK phase 0, slot 1 at phase 2

// TIMER AND COUNTER WIDTHS
localparam integer RSD_TIMER_W = 9;  // bank timers in 1.25 ns slots, up to 511
localparam integer RSD_REFI_W = 13;  // tREFI in slots
localparam integer RSD_AGE_W = 14;  // request age in clocks
localparam integer RSD_DEBT_W = 5;  // refresh debt, -8 to +15, two's complement

// ROW-CLOSE POLICY
localparam integer RSD_POLICY_W = 2;
localparam [RSD_POLICY_W-1:0] RSD_POLICY_CLOSED = 2'd0;
localparam [RSD_POLICY_W-1:0] RSD_POLICY_OPEN = 2'd1;
localparam [RSD_POLICY_W-1:0] RSD_POLICY_ADAPTIVE = 2'd2;

// ALL-BANK FALLBACK
// A PC falls back to PREA and REFab when more than this many of its banks are forced. A forced
// burst of up to eight REFpbs costs a waiting bank no more than the fallback at every bank count.
localparam integer RSD_FALLBACK_BANKS = 8;

// PHY CONTRACT
localparam integer RSD_PHY_WDATA_LAT = 2;  // clocks from WR on the port to its data on the port
localparam integer RSD_PHY_RD_LAT_MIN = 4;  // clocks from RD on the port to its data
localparam integer RSD_PHY_RD_LAT_MAX = 24;
localparam integer RSD_RET_FIFO_DEPTH = 32;  // read tag pairs, covers RSD_PHY_RD_LAT_MAX

