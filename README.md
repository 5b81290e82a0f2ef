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
| streaming reads, 16 IDs, 128 B, refresh below 85 C | 90% of 51.2 GB/s | 99.4% | test (stream 48 32) |
| mixed traffic, data-bus use | 80% | 72.9% | test (mixed 48 32) |
| gather, random 32 B reads | 30% of peak | 21.8% at 0.44 ACT per clock per PC | test (gather 48 32) |
| PHY update ack with forced refresh pending | 96 clocks plus 140 per REFab, at most 516 | no miss in either test, both sizes | test (update_phy, case_update_back_to_back) |
| rsd_axi alone, 48 banks, depth 32, slow corner | 400 MHz | 83,707 cells, worst setup slack +154 ps | synth-rsd_axi |
| rsd_sched alone, 48 banks, depth 32, slow corner | 400 MHz | 112,297 cells, worst setup slack -696 ps | synth-rsd_sched |
| rsd_pc, 48 banks, depth 32, slow corner | 400 MHz | not measured, see known issues | synth-rsd_pc |
| CI run (.ci/run) on a clean clone, 8 cores | well inside 120 minutes on 2 cores | lint 164 s, elab 1,239 s, test 1,726 s (see known issues) | .ci/run |

The two synthesis figures were measured on the RTL before its last changes to rsd_sched (row close for
streams, urgency) and rsd_axi (the outstanding-request flag for self-refresh), and have not been measured
again. Synthesis runs time data pins only, because resets are buffered at placement. In a run of one module the
SDC puts 40% of the clock on every port of that module, so a path from a port is timed tighter than it is
inside the block, where most of these ports are driven by flops.

## Known issues

Tests marked known in the test lists run in every CI run, and their failure does not fail it.

- mixed (48 banks, depth 32) measures 72.9% data-bus use against the 80% target.
- gather (48 banks, depth 32) measures 21.8% of peak against the 30% target, with 0.44 ACT per clock per
  pseudo-channel against the 0.6 that 30% would need. The empty slots wait for ACT and tRCD (46%) and for
  tFAW and tRRD (32%), so the DRAM side is still the limit, not the AXI port, which took 0.87 AR per clock.
  One AR per clock caps gather at 25% of peak through the required port (design review B1). At 16 banks and
  depth 8 gather measures 8.1%, held by the eight read entries per pseudo-channel.
- case_mode_watermark_full_reads fails. With the read queue full of row hits, writes at the high watermark
  wait until they turn urgent (about 1,100 clocks) instead of turning the pseudo-channel to write mode. The
  cause is not found yet.
- rsd_ref gives an owed REFpb to a closed bank even while requests for that bank are queued, which can stall
  a streamed bank for tRFCpb. Only the pull-in path avoids busy banks.
- The slot monitor puts an empty slot under the cause of the queued column that got furthest, so indirect
  effects, such as a refreshing bank holding up the in-order queue, appear under other causes.
- Timing closure is not shown. make synth-rsd_axi meets 400 MHz at the slow corner (+154 ps). make
  synth-rsd_sched misses it by 696 ps on paths from the refresh request input ref_req_bank to bank_local_q
  (46 levels), timed with 40% of the clock on the input as the SDC puts it on every port of a module run
  alone. make synth-rsd_pc read the design in 7 minutes and 6.2 GB and then ran Yosys's ABC mapping for
  over two and a half hours without finishing, so neither rsd_pc nor the whole block has a cell count or a
  slack, and the failing scheduler path is not pipelined yet. Two earlier runs of the whole block stopped in
  the read step for lack of memory. make pnr has not been run.
- The mutants of rsd_sched are not in CI. m019 survives its test (case_mode_no_urgency) and m024 survives
  the rsd_sched bench. The m024 term only orders a read and a write row command that wait in the same clock,
  and no check from the specification tells the two orders apart, so it is put to the architect as a
  waiver. dv/mutants/results.rst comes from the last full make mutants and predates rows m031 to m033.
- A testbench build at 48 banks and depth 32 takes about 17 CPU-minutes, and make test builds five models.
  On a clean clone with 8 cores, lint took 164 s, the elaboration 1,239 s on its own
  (one Yosys process, most of it in the proc and check passes over the flat design), and make test 1,726 s
  in a run that shared the machine with other work. That is far above the ten-minute aim. From the CPU time
  of each step the whole .ci/run is estimated at 95 to 110 minutes on 2 cores, which is inside the
  120-minute limit but not well inside it. formal and mutants-ci were not timed in a clean-clone run.
- After a reset the controller forgets refresh it pulled in, so the REFab entries of the default table can
  take a bank that the DRAM still counts as pulled in below -8. init_skew and reset_states turn the device
  model's debt check off from each reset to READY for this reason.
- With urgent entries in both directions the read/write mode alternates after its dwell, so urgent entries
  are served oldest first only within one direction, and the derivation of S does not cover the dwell.
- The age-cap bound holds only for UPDATE_INTERVAL of zero or at least S (3,000 clocks), because the quiesce
  before a controller-initiated update counts in the wait.
- The age checker ends a wait when the queue entry has no pending column, from rsd_rq's pending bits rather
  than from the column commands at the port. The testbench's port checks (read_limit, and the worst wait in
  gather) do not leave out update or self-refresh clocks, and no test that uses them has updates.
- rsd_init's table handshake with the pseudo-channels has no bound assertion.
- coverage is not in CI. Its flow exists (make coverage), and a partial run on an earlier state measured
  93.7% of lines and 86.5% of branches, below the 90% branch target.
- The reorder-list proof is bounded at depth 8, and the age-bound proof of the queues and scheduler is not
  built.
- registers (48 banks, depth 32) fails on the age checker's cap assertion at 83 us, after its register
  checks, while it runs traffic under programmed timing sets. Leaving out entries that wait through a cap the
  test lowers to 16 did not change it. The cause is not found. The specification derives S for the default
  timing set only, so a slower programmed set may exceed the cap, or the checker or the RTL may be wrong.
- A pseudo-channel enters self-refresh only while the whole AXI port has nothing outstanding, because the
  pseudo-channel of a request is known only after its split. Traffic to the other pseudo-channel, or R and B
  responses the master holds back, keep it out of self-refresh.
