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

  // AGE BOUND
  // The age checker decides ERROR.AGE_BOUND for a read in the last clock it has seen (1 set, 0 clear, -1 either).
  // Call these after the edge that completes the read, so the checker has seen that clock.
  import "DPI-C" function int rsd_age_bound_expected();

  localparam logic [31:0] ERROR_AGE_BOUND_BIT = 32'h10;

  // ERROR bits that differ from the expected ones where they count, with AGE_BOUND always taken from the checker
  function automatic logic [31:0] error_mismatch(input logic [31:0] data, input logic [31:0] expected,
                                                 input logic [31:0] care = 32'hffff_ffff);
    int bound = rsd_age_bound_expected();
    expected = (bound == 1) ? (expected | ERROR_AGE_BOUND_BIT) : (expected & ~ERROR_AGE_BOUND_BIT);
    care = (bound < 0) ? (care & ~ERROR_AGE_BOUND_BIT) : (care | ERROR_AGE_BOUND_BIT);
    return (data ^ expected) & care;
  endfunction

  // OR of the expected ERROR bits and ERROR_ENABLE, X while AGE_BOUND alone decides and may be either
  function automatic logic irq_expected(input logic [31:0] errors, input logic [31:0] enable);
    int bound = rsd_age_bound_expected();
    if ((errors & ~ERROR_AGE_BOUND_BIT & enable) != 0) return 1'b1;
    if ((enable & ERROR_AGE_BOUND_BIT) == 0 || bound == 0) return 1'b0;
    return (bound == 1) ? 1'b1 : 1'bx;
  endfunction

endpackage
