`timescale 1ps / 1ps

package rsd_model_pkg;

  // SETUP
  import "DPI-C" function void rsd_model_init(
    input int num_banks,
    input int row_bits,
    input int settle_cycles,
    input int zero_fill
  );
  import "DPI-C" function void rsd_model_set_masks(
    input int mask_pc,
    input int mask_bg0,
    input int mask_bg1,
    input int mask_ba0,
    input int mask_ba1
  );
  import "DPI-C" function void rsd_model_reset(input longint cycle);

  // AXI HANDSHAKES
  import "DPI-C" function string rsd_model_aw(
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst,
    input longint cycle
  );
  import "DPI-C" function string rsd_model_w(
    input bit [1023:0] data,
    input bit [127:0] strb,
    input int last,
    input longint cycle
  );
  import "DPI-C" function string rsd_model_b(
    input int id,
    input int resp,
    input longint cycle
  );
  import "DPI-C" function string rsd_model_ar(
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst,
    input longint cycle
  );
  import "DPI-C" function string rsd_model_r(
    input int id,
    input bit [1023:0] data,
    input int resp,
    input int last,
    input longint cycle
  );

  // QUERIES
  import "DPI-C" function int rsd_model_reads_outstanding();
  import "DPI-C" function int rsd_model_writes_outstanding();
  import "DPI-C" function string rsd_model_final();
  import "DPI-C" function longint rsd_model_checked_bytes();
  import "DPI-C" function longint rsd_model_free_order_bytes();

  // MEMORY CONTENTS
  import "DPI-C" function int rsd_model_pattern_byte(
    input int pc,
    input int sid,
    input int bg,
    input int ba,
    input int row,
    input int col,
    input int byte_index
  );
  import "DPI-C" function int rsd_model_initial_byte(input int addr);

endpackage
