# Resende-HBMC

Resende-HBMC is an HBM3 channel controller. It runs one 64-bit channel as two independent 32-bit
pseudo-channels at 6.4 Gb/s per pin (51.2 GB/s peak) behind a 1,024-bit AXI4 slave port, and it ends at a
command-level PHY interface with one row-command slot and two column-command slots per pseudo-channel and
clock. The RTL is Verilog-2005 on a single 400 MHz clock, one sixteenth of the pin rate.

```
            AXI4 AW/W/AR                        APB4
                 |                               |
           +-----------+                   +-----------+
   R/B <---|  rsd_axi  |<------------------|  rsd_csr  |----> irq
           | map, split|                   +-----------+
           | reorder   |                   +-----------+
           +-----------+                   |  rsd_init |<---> PHY init, updates
            |         |                    +-----------+
     +------+         +------+                 | stop, init commands
     v                       v                 v
 +---------------------+ +---------------------+
 | rsd_pc (PC0)        | | rsd_pc (PC1)        |<-- temperature
 |  rsd_rq   rsd_rmw   | |  rsd_rq   rsd_rmw   |
 |  rsd_sched rsd_bank | |  rsd_sched rsd_bank |
 |  rsd_ref            | |  rsd_ref            |
 +---------------------+ +---------------------+
   | 1 row + 2 column slots, write and read data per PC
   v
  PHY (testbench model) -> HBM3 device model
```

## Features

- AXI4 slave with 128 reads and 64 writes in flight, FIXED, INCR and WRAP bursts of every size, the XOR
  address hash, DECERR for unmapped stack IDs, and a per-ID reorder list so that same-ID reads return in
  order while both pseudo-channels reorder freely.
- Per pseudo-channel 32 read and 32 write entries of up to 128 bytes (8 to 32 by parameter), a row-hit CAM,
  age matrices, per-column hazards in acceptance order, read-after-write forwarding, write merging and
  read-merge-write for partial columns.
- A three-stage FR-FCFS scheduler with two column slots, read/write batching with watermarks, an age cap,
  and closed, open and adaptive row policies.
- Bank timers in 1.25 ns slot units for 16 to 48 banks, with bank-group, tRRD and tFAW windows.
- Per-bank refresh with up to eight postponed or pulled in, the all-bank fallback, a temperature-driven rate,
  and self-refresh.
- A firmware-loaded initialization table, PHY-initiated and periodic controller-initiated updates, APB
  registers with activity counters and sticky errors, and a C register header (sw/rsd_hbmc_regs.h).

The interface is specified in doc/interface.rst and the registers in doc/registers.rst. doc/design.rst
describes the inside, doc/design_review.rst keeps the review findings and their tests, and doc/test_plan.rst
the test plan.

## Using it

The test command, which CI runs through .ci/run:

```
make lint && make elab && make test && make formal && make mutants-ci
```

.ci/run starts make elab in the background beside lint and test, because elab is one Yosys process of about
7 GB at full size and lint and test keep their compile jobs within the job slots of make. It prints the time
of every step.

| target | what it does |
| --- | --- |
| lint | Verilator -Wall and slang on every shipped size, Verible format check |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| test | unit benches and the top-level tests of dv/tests (tests.list, ctrl_tests.list, sweep.list, cases/cases.list) |
| formal | SymbiYosys proofs of dv/formal |
| mutants-ci | the mutants of the units that have joined CI (dv/mutants) |
| model | Murphi models of the ordering protocol with rumur (outside CI) |
| coverage | line, branch and cover-point coverage (outside CI) |
| synth | full-size synthesis and timing on ASAP7 at the slow corner, one run per top (outside CI) |
| pnr | the OpenROAD flow at 16 banks and depth 8 (outside CI) |

make synth times the full size (48 banks, depth 32) as two runs from one config and SDC, one pseudo-channel
(rsd_pc) and the AXI slave (rsd_axi), because the whole block does not fit in one Yosys run beside other work.
`make synth-<module>` times any other module alone, and `make synth SYNTH_TOPS=rsd_hbmc` the whole block.
`make pnr` runs the whole design at reduced size (16 banks, queue depth 8) from the same config and SDC,
because the full size is expected above 40,000 cells.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| streaming reads, 16 IDs, 128 B, refresh below 85 C | 90% of 51.2 GB/s | @STREAM@ | test (stream 48 32) |
| mixed traffic, data-bus use | 80% | @MIXED@ | test (mixed 48 32) |
| gather, random 32 B reads | 30% of peak | @GATHER@ | test (gather) |
| PHY update ack with forced refresh pending | 96 clocks plus 140 per REFab, at most 516 | checked by the PHY model in every run, no miss | test (update_phy, case_update_back_to_back) |
| rsd_axi alone, 48 banks, depth 32, slow corner | 400 MHz | 83,707 cells, worst setup slack +154 ps | synth-rsd_axi |
| rsd_sched alone, 48 banks, depth 32, slow corner | 400 MHz | 112,297 cells, worst setup slack -696 ps | synth-rsd_sched |
| rsd_pc, 48 banks, depth 32, slow corner | 400 MHz | not measured, see known issues | synth-rsd_pc |
| CI run (.ci/run) on a clean clone | well inside 120 minutes on 2 cores | @CITIME@ | .ci/run |

Synthesis runs time data pins only, because resets are buffered at placement. In a run of one module the
SDC puts 40% of the clock on every port of that module, so a path from a port is timed tighter than it is
inside the block, where most of these ports are driven by flops.

## Known issues

Tests marked known in the test lists run in every CI run, and their failure does not fail it.

@KNOWN@
