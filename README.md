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
- registers fails at both sizes. The lost APB writes seen earlier came from the testbench's APB master
  (Verilator committed the PSEL writes of two inlined transfers in source order, so a transfer that started
  in the clock the previous one ended was dropped), which now drives PSEL from transfer counts. At 16 banks
  and depth 8 the test now stops on the bank checker's assertion that tRC covers tRAS plus tRP, after it
  writes timing registers with patterns that break that relation. Whether the test must keep the timings
  consistent or the block must reject such values is not settled yet. init_table and counters pass.
- update_phy and refresh_forced_hit fail at 48 banks and depth 32 on the age-cap error bit. Request ages keep
  counting while a PHY update holds the channel, which the specification excludes from the wait, and a
  forced refresh that breaks a row-hit stream pushes a waiting request past the cap.
- make synth has not completed at full size, so no timing figure or cell count exists, and make pnr has not
  been run. Two runs stopped in the flow's first step, where Yosys reads the design through slang and holds
  about 7 GB. The first ran 65 minutes beside several testbench builds on a machine out of memory and was
  stopped, the second was killed by the out-of-memory killer. The flow needs a machine to itself.
- The top-level tests run at 16 banks with depth 8 and at 48 banks with depth 32. 32 banks and depth 16 are
  linted and elaborated but not simulated at the top level.
- coverage is not in CI. Its flow exists (make coverage), and a partial run on an earlier state measured
  93.7% of lines and 86.5% of branches, below the 90% branch target.
- The mutant m017 is waived (see dv/mutants/mutants.tsv), and only the shares of rsd_axi, rsd_rq,
  rsd_bank and rsd_rmw are drawn. The shares of rsd_sched, rsd_ref, rsd_init and rsd_csr are not drawn yet.
- The reorder-list proof is bounded at depth 8, and the age-bound proof of the queues and scheduler is not
  built. The rsd_bank proofs run at the small timing set (bank_legal, bank_groups) and at the default slot
  counts (bank_timing, 4 banks).
- A testbench build at 48 banks and depth 32 takes about 25 minutes and a few compile jobs of up to 5 GB
  each, because Verilator puts the test tasks into one very large function, so make test takes far longer
  than ten minutes. The compile of each model is held to VERILATOR_JOBS (two) jobs for this reason.
- A wait entry of N clocks in the initialization table holds the sequence for N + 1 clocks.
- rsd_ref picks the REFpb bank by debt class (6 and up, 4 to 5, 1 to 3, pull-in) and then by index, not by
  the highest debt. With bank 13 at debt 5 and bank 0 at debt 4 it refreshes bank 0 first. A unit bench of
  rsd_ref showed this, and the bench is not in the suite yet.
- A rate step from 1x to 4x late in a tREFI interval owes several ticks at once, so a bank at debt 5 that is
  not yet forced can pass +8. The rsd_ref bench saw this once in a random run at 48 banks.
- rsd_init shares one request valid between both pseudo-channels for table entries. If one PC acknowledged
  an entry before the other, the first would issue it again. At the top level both PCs acknowledge in the
  same clock, so no test shows it.
- A write to ERROR with byte 0 of PSTRB clear still clears the sticky bits of byte 0.
- doc/interface.rst has no self-refresh section: entry and exit triggers, requests during entry and tXS, and
  the reset during self-refresh follow the architecture but are not specified. A read accepted just before
  the idle timeout still lets SRE go out and then waits out tXS.
