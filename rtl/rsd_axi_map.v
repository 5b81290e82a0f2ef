// Address map from an AXI byte address to pseudo-channel, bank, row and chunk column.
module rsd_axi_map #(
    parameter integer ROW_W = 15
) (
    addr,
    cfg_mask_pc,
    cfg_mask_bg0,
    cfg_mask_bg1,
    cfg_mask_ba0,
    cfg_mask_ba1,
    map_pc,
    map_bank,
    map_row,
    map_chunk
);

  `include "rsd_defs.vh"

  input wire [RSD_AXI_ADDR_W-1:0] addr;
  input wire [ROW_W-1:0] cfg_mask_pc;
  input wire [ROW_W-1:0] cfg_mask_bg0;
  input wire [ROW_W-1:0] cfg_mask_bg1;
  input wire [ROW_W-1:0] cfg_mask_ba0;
  input wire [ROW_W-1:0] cfg_mask_ba1;
  output wire map_pc;
  output wire [RSD_BANK_W-1:0] map_bank;
  output wire [ROW_W-1:0] map_row;
  output wire [RSD_CHUNK_W-1:0] map_chunk;

  wire [RSD_SID_W-1:0] sid;
  wire [ RSD_BG_W-1:0] bg;
  wire [ RSD_BA_W-1:0] ba;

  // FIXED FIELDS
  assign map_row = addr[RSD_ADDR_ROW_LSB+:ROW_W];
  assign map_chunk = addr[RSD_ADDR_CHUNK_LSB+:RSD_CHUNK_W];
  assign sid = addr[RSD_ADDR_SID_LSB+:RSD_SID_W];

  // ROW PARITY HASH
  assign map_pc = addr[RSD_ADDR_PC_BIT] ^ (^(map_row & cfg_mask_pc));
  assign bg[0] = addr[RSD_ADDR_BG_LSB] ^ (^(map_row & cfg_mask_bg0));
  assign bg[1] = addr[RSD_ADDR_BG_LSB+1] ^ (^(map_row & cfg_mask_bg1));
  assign ba[0] = addr[RSD_ADDR_BA_LSB] ^ (^(map_row & cfg_mask_ba0));
  assign ba[1] = addr[RSD_ADDR_BA_LSB+1] ^ (^(map_row & cfg_mask_ba1));

  assign map_bank = {sid, bg, ba};

endmodule
