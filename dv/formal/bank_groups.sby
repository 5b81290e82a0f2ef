# k-induction, depth 9. rsd_bank at 16 banks (four bank groups) with the small timing set of the harness.
[options]
mode prove
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top bank_legal_harness -G NUM_BANKS=16 -G AGE_W=4 -G SMALL_TIMING=1 rsd_bank_timer.v rsd_bank_entry.v rsd_bank.v rsd_bank_formal_props.sv bank_legal_harness.sv
prep -top bank_legal_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
include/rsd_timing.vh rtl/include/rsd_timing.vh
rtl/rsd_bank_timer.v
rtl/rsd_bank_entry.v
rtl/rsd_bank.v
dv/bind/rsd_bank_formal_props.sv
dv/formal/bank_legal_harness.sv
