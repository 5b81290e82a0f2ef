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

The test command, which CI runs through .ci/run one target after another:

```
make lint && make elab && make test && make formal && make mutants-ci
```

| target | what it does |
| --- | --- |
| lint | Verilator -Wall and slang on every shipped size, Verible format check |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| test | unit benches and the top-level tests of dv/tests (tests.list, ctrl_tests.list, cases/cases.list) |
| formal | SymbiYosys proofs of dv/formal |
| mutants-ci | the mutants of the units that have joined CI (dv/mutants) |
| model | Murphi models of the ordering protocol with rumur (outside CI) |
| coverage | line, branch and cover-point coverage (outside CI) |
| synth | full-size synthesis and timing on ASAP7 at the slow corner (outside CI) |
| pnr | the OpenROAD flow at 16 banks and depth 8 (outside CI) |

`make pnr` runs the whole design at reduced size (16 banks, queue depth 8) from the same config and SDC as
`make synth`, because the full size is expected above 40,000 cells.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| streaming reads, 16 IDs, 128 B, refresh below 85 C | 90% of 51.2 GB/s | 86.6% | test (stream) |
| mixed traffic, data-bus use | 80% | 65.9% | test (mixed) |
| gather, random 32 B reads | 30% of peak | not measured | none yet |
| PHY update ack with forced refresh pending | 96 clocks plus 140 per REFab, at most 516 | see known issues | test (update_phy, case_update_back_to_back) |
| clock on ASAP7 | 400 MHz | not measured | synth |

## Known issues

Tests marked known in the test lists run in every CI run, and their failure does not fail it.

- stream (48 banks, depth 32) measures 86.6% of peak against the 90% target.
- mixed (48 banks, depth 32) measures 65.9% data-bus use against the 80% target.
- The gather use case has no test yet, so its figure and the DRAM-side ACT rate are not measured. One AR per
  clock caps gather at 25% of peak, below the 30% target.
- registers and init_table fail: after the first register write of a test, later APB writes to the same
  register block read back unchanged in the top-level testbench, while a small bench of rsd_csr alone takes
  every write. The cause is not found yet.
- counters fails: ROW_HITS counts clocks with at least one row-hit column command, and FORWARDS counts read
  chunks served by forwarding, while the register description counts columns.
- update_phy and refresh_forced_hit fail at 48 banks and depth 32 on the age-cap error bit. Request ages keep
  counting while a PHY update holds the channel, which the specification excludes from the wait, and a
  forced refresh that breaks a row-hit stream pushes a waiting request past the cap.
- make synth has not completed at full size, so no timing figure or cell count exists yet, and make pnr has
  not been run.
- The top-level tests run at 16 banks with depth 8 and at 48 banks with depth 32. 32 banks and depth 16 are
  linted and elaborated but not simulated at the top level.
- coverage is not in CI. Its flow exists (make coverage), and a partial run on an earlier state measured
  93.7% of lines and 86.5% of branches, below the 90% branch target.
- The mutant m017 is waived (see dv/mutants/mutants.tsv), and only the shares of rsd_axi, rsd_rq,
  rsd_bank and rsd_rmw are drawn. The shares of rsd_sched, rsd_ref, rsd_init and rsd_csr are not drawn yet.
- The formal proofs of rsd_bank use a small timing set, and the reorder-list proof is bounded at depth 8.
  The age-bound proof of the queues and scheduler is not built.
- A testbench build at 48 banks and depth 32 takes about 25 minutes, because Verilator puts the test tasks
  into one very large function, so make test takes far longer than ten minutes.
- A wait entry of N clocks in the initialization table holds the sequence for N + 1 clocks.
