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
 |  rsd_ref rsd_rq_buf | |  rsd_ref rsd_rq_buf |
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
  age matrices, per-column hazards in acceptance order, read-after-write forwarding, merging of write chunks
  without partial columns, and read-merge-write for partial columns.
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
make lint && make elab && make test && make coverage && make formal && make mutants-ci
```

.ci/run starts make elab in the background beside lint, and the testbench builds start once both have ended.
make formal then runs in one job slot of its own beside make test, make coverage and make mutants-ci, so the
proofs take up whatever the builds and tests leave idle. Every Verilator build compiles through ccache, with
the cache under build/ccache, so the runtime objects are compiled once and a mutant's model reuses the
objects of make test's model that its fault does not touch. .ci/run prints the wall-clock and CPU time of
every step.

| target | what it does |
| --- | --- |
| lint | Verilator -Wall and slang on every shipped size, Verible format check |
| elab | Yosys reads each unit at 48 banks and depth 32 and the whole design flat at 16 banks and depth 8, and rejects latches, loops, undriven and multiply driven nets |
| test | unit benches and the top-level tests of dv/tests (tests.list, ctrl_tests.list, sweep.list, cases/cases.list), on models built with coverage counters |
| coverage | merges the coverage data of make test and checks lines, branches and the test plan's cover points (dv/coverage) |
| formal | SymbiYosys proofs of dv/formal |
| mutants-ci | every row of the mutant table (dv/mutants), each against its test |
| model | Murphi models of the ordering protocol with rumur (outside CI) |
| synth | full-size synthesis and timing of the whole block on ASAP7 at the slow corner (outside CI) |
| pnr | the OpenROAD flow at 16 banks and depth 8, one run per layout top (outside CI) |
| gate | the netlist at 16 banks and depth 8 out of reset from X in Icarus (gate-reset) and running smoke (gate-smoke) (outside CI) |

make synth times the whole block at full size (48 banks, depth 32) in one run from one config and SDC.
Synthesis is hierarchical, so ABC maps one kept module at a time and the report gives cells and area per
unit. `make synth-<module>` times any module alone. At 16 banks and depth 8 the whole block is
262,889 cells, well past the 40,000 at which one layout run fits this machine, so `make pnr` lays out every
piece of logic of rsd_hbmc as a top of its own, one after another, from the same config and SDC:

- the units rsd_rmw, rsd_ref, rsd_bank, rsd_sched, rsd_init and rsd_csr, whole;
- rsd_rq (42,676 cells at that size) in two parts, because its detailed routing as one run was killed at
  19.9 GB, less than half way through its first pass: the data buffers with their 48 macros (rsd_rq_buf, which
  rsd_pc holds beside rsd_rq) and the rest of the unit (rsd_rq);
- the refresh and update holds between rsd_rq and rsd_sched (rsd_pc_hold), which have no clock, so their
  port delays refer to a virtual clock of the same period;
- rsd_axi (75,654 cells) as its nine parts (make pnr-rsd_axi), each with the parameters rsd_axi gives it,
  which the Makefile derives from the same definitions (the two command FIFOs are one module at two depths,
  so each gets a run of its own);
- the reset synchronizer (rsd_rst_sync).

What rsd_hbmc, rsd_pc and rsd_axi hold above these tops is wiring. A layout passes when every net is routed,
the router reports no DRC or antenna violation, check_setup finds every port with its delays and every
endpoint clocked, and no setup or hold slack is negative at the WC and BC corners. make pnr lays out every
top even when one fails, and fails if any did.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| streaming reads, 16 IDs, 128 B, refresh below 85 C | 90% of 51.2 GB/s | 99.55% | test (stream 48 32) |
| mixed traffic, data-bus use | 80% | 77.55% | test (mixed 48 32) |
| gather, random 32 B reads | 30% of peak | 24.6% at 0.49 ACT per clock per PC, 0.98 AR per clock | test (gather 48 32) |
| gather, worst read wait | below the age cap (10,240 clocks, reset value) | 242 clocks | test (gather 48 32) |
| PHY update ack | within the per-PC bound r + 96 + X and the fixed bound of the specification (516, 608 and 800 clocks at 16, 32 and 48 banks) | no miss in any test, both sizes | test (the PHY model checks every update) |
| line and branch coverage | 90% each | 99.5% of lines (2,331 of 2,342), 99.6% of branches (901 of 905), three exclusions with their reasons | coverage |
| cover points of the test plan | every one hit | 54 of 54 | coverage |
| proofs | every job PASS | 23 of 23 jobs PASS | formal |
| mutants | every row killed, at most two waived | 33 of 33 killed, none waived | mutants-ci, mutants |
| CI run (.ci/run) on a clean clone | under 90 minutes on 2 cores | 50.8 minutes on 2 cores (taskset, CI=true, empty HOME, commit 0dd2da9, with layouts running on the other cores): lint 46 checks, elab 13 runs, test 171 passed with 3 known failures, coverage passed, mutants-ci 33 of 33, formal 23 of 23 | .ci/run |

The use-case figures are measured at 48 banks and depth 32, the size the targets apply to. At 16 banks and
depth 8 the eight read entries of a pseudo-channel cannot cover the read latency. Each figure is one run of
its test line, and the master queues its first request as soon as it reads READY. Stream is measured over
the 200,000 clocks that start with the first AR handshake, and mixed and gather over the 100,000 clocks that
start 5,000 clocks after the first request is queued. In all three the PHY model returns read data L = 9
clocks after the RD, and the AXI master drives this stimulus:

- stream: 128-byte reads to consecutive addresses, IDs 0 to 15 in turn, with a new AR queued whenever 8 or
  fewer wait at the master.
- mixed: 128-byte requests, eight to each row and rows drawn over all banks, with the direction drawn per
  request (one in three a write), so the requests of a row mix reads and writes. IDs are drawn from 0 to 31,
  and the next row's eight requests are queued whenever 48 or fewer AR, AW and W transfers wait at the master.
- gather: 32-byte reads to random mapped addresses, IDs drawn from 0 to 255, with a new AR queued whenever 16
  or fewer wait at the master.

Synthesis at 48 banks and depth 32, slow corner, 400 MHz (2,500 ps). The whole block was synthesized and
timed in one run (make synth, 48 minutes and 7.6 GB at its peak on a machine shared with layout runs), so
paths that cross units are timed as they are in the block. The run is of the RTL of this release:

| instance | cells | area (um2) | make target |
| --- | --- | --- | --- |
| rsd_hbmc, whole block | 920,046 (97 macros) | 125,126.3 | synth |
| rsd_pc, PC0 (rsd_rq, rsd_rq_buf, rsd_sched, rsd_bank, rsd_ref, rsd_rmw, rsd_pc_hold) | 406,142 (48 macros) | 55,064.1 | synth |
| rsd_pc, PC1 | 406,319 (48 macros) | 55,070.0 | synth |
| rsd_axi | 88,905 (1 macro) | 12,460.5 | synth |
| rsd_csr | 12,024 | 1,670.5 | synth |
| rsd_init | 6,648 | 860.1 | synth |

The worst setup slack of the block is +175.4 ps, from the PHY read-data valid input to the owed-copy counts of
a write entry in rsd_rq (30 levels), with no negative slack anywhere, and +265.6 ps between registers (the
row slot of rsd_sched to its urgent-ACT flag, 48 levels).

Synthesis runs time data pins only, because resets are buffered at placement. The block run puts 40% of the
clock on its own ports. The runs of single modules (make synth-<module>, and the former rows per unit) put 40%
on each port of that module and 10% on the inputs that a flop drives inside rsd_hbmc, so two such runs can
together grant a path that crosses both units up to 120% of the clock. They bound the paths inside each unit
only, and the block run is the one that shows 400 MHz for the block.

Layout at 16 banks and depth 8 (make pnr-<top>, WC and BC corners, instances after layout without fill). Every
row but rsd_rq_buf passes, with every net routed and no router DRC or antenna violation:

| top | instances | setup slack WC / BC | hold slack WC / BC | flow time, peak memory |
| --- | --- | --- | --- | --- |
| rsd_rmw | 862 | +69.9 / +276.8 ps | +27.0 / +7.2 ps | 2.8 min, 0.9 GB |
| rsd_ref | 4,965 | +353.2 / +406.0 ps | +19.1 / +3.3 ps | 11.6 min, 1.7 GB |
| rsd_bank | 15,941 | +387.8 / +828.1 ps | +32.2 / +6.3 ps | 40.4 min, 4.4 GB |
| rsd_sched | 40,545 | +172.2 / +844.8 ps | +37.8 / +4.6 ps | 107 min, 13.4 GB |
| rsd_rq | 35,873 | +17.0 / +251.4 ps | +27.6 / +3.0 ps | 47.0 min, 11.0 GB |
| rsd_rq_buf | 37,799 after global routing | +98.0 ps at WC after global routing | +19.4 ps after global routing | detailed routing not finished |
| rsd_pc_hold | 1,178 | +74.0 / +282.9 ps | +149.4 / +110.7 ps | 1.9 min, 0.9 GB |
| rsd_init | 8,688 | +753.1 / +1,114.1 ps | +24.4 / +6.3 ps | 20.1 min, 2.6 GB |
| rsd_csr | 16,844 | +94.1 / +292.7 ps | +39.2 / +3.1 ps | 20.6 min, 4.6 GB |
| rsd_axi_rsplit | 1,772 | +112.6 / +292.5 ps | +16.7 / +8.2 ps | 4.0 min, 1.1 GB |
| rsd_axi_wsplit | 19,834 | +69.7 / +277.3 ps | +36.3 / +6.9 ps | 44.5 min, 4.7 GB |
| rsd_axi_rob | 19,873 | +51.8 / +264.6 ps | +44.0 / +7.1 ps | 47.9 min, 5.0 GB |
| rsd_axi_rdrain | 32,739 | +53.6 / +273.7 ps | +48.9 / +6.9 ps | 51.3 min, 8.3 GB |
| rsd_axi_ar_fifo | 2,514 | +783.8 / +1,119.8 ps | +32.6 / +15.5 ps | 6.2 min, 1.1 GB |
| rsd_axi_aw_fifo | 30,549 | +718.3 / +1,061.0 ps | +72.5 / +12.4 ps | 42.1 min, 7.6 GB |
| rsd_axi_bresp | 4,765 | +441.6 / +982.6 ps | +12.3 / +8.1 ps | 10.8 min, 1.6 GB |
| rsd_axi_decerr | 931 | +1,163.4 / +1,318.4 ps | +10.7 / +8.9 ps | 2.6 min, 0.9 GB |
| rsd_axi_limit | 210 | +265.8 / +365.8 ps | +21.3 / +9.1 ps | 1.3 min, 1.0 GB |
| rsd_rst_sync | 37 | +1,262.5 / +1,363.1 ps | +21.9 / +15.1 ps | 1.2 min, 0.9 GB |

The flow time is the sum of the flow's step logs, and the peak memory the largest of any step, both on a
machine shared with other builds. The runs were made one top at a time with make pnr-<top>, on the RTL of this
release, and their reports were read again with the check_setup section of syn/pnr_report.tcl, which every
finished run passes. rsd_axi_rdrain, rsd_rq and rsd_rq_buf were run to global routing first and then continued
by make pnr-<top> from those results, with the same commit and settings. The exception is rsd_sched, whose row
is the run of commit f2086fe, before the check_setup section existed. Its RTL, its settings in syn/config.mk
and its lines in the SDC have not changed since. Of this release only its floorplan was made, and check_setup
finds nothing there. The whole make pnr, one top after another in one command, was not run on this release.

Settings that differ by top, each with its reason in syn/config.mk:

- rsd_sched, rsd_rq and rsd_rq_buf plan their cores at 30% utilization (rsd_rst_sync at 10%, because one
  flop and two tap cells do not fit a row at 40%), every other top at 40%.
- rsd_rq and rsd_rq_buf place the clock pin at the middle of an edge, build the clock tree of BUFx16f and route
  up to M9, because the data-buffer macros block M1 to M4.
- The hold repair of rsd_axi_rdrain, rsd_rq and rsd_rq_buf may use the hold buffer HB4xp67, which the
  platform keeps out of the flow with every other xp cell, and the repair of rsd_rq and rsd_rq_buf may make
  50,000 passes instead of 10,000.
- rsd_axi_rdrain builds its clock tree from sink clusters of up to 30, which lowers the insertion delay that
  its input hold paths pay for.
- rsd_axi_rob is mapped with ABC's area script and its setup repair works to 50 ps of slack, and the setup
  repair of rsd_rq_buf works to 100 ps, so that its hold repair leaves headroom for the routed wires.

Each unit is laid out with the budgets of its own ports, so every input of a top has a minimum delay of 5% of
the clock from the ideal edge, while its capturing flops see the clock tree's insertion delay (a few hundred
picoseconds at WC). Hold repair pads every such path, for example with 6,607 HB4xp67 in rsd_axi_rdrain and
7,623 BUFx2 in rsd_axi_aw_fifo. Inside rsd_hbmc the launching flop sees an insertion delay as well, so much of
that padding stands for nothing there, and the instance counts and areas of the table include it.

make gate-reset and make gate-smoke pass on the netlist of the RTL at commit 7c029fe (16 banks, depth 8,
273,364 cells), and were not run on the RTL of this release. gate-reset leaves reset from X in Icarus with
every control output known. gate-smoke runs the smoke test with hierarchical Verilation and the platform's
combinational cell models, and ends it at clock 673, the clock at which the RTL model ends it. On a machine
shared with other builds, synthesis of the netlist took 51 minutes (1.1 GB), the Icarus build and run 8
minutes (3.3 GB), and the Verilator model build 37 minutes (2.5 GB in its largest process).

A test run with +TRACE=<file> writes the DUT's port activity clock by clock, so the runs of two models of one
test line can be compared. Of the 16-bank, depth-8 lines, 17 were run on the gate model before the runs were
stopped, and all pass. Thirteen give port traces identical to the RTL model's. In the other four (bursts seed
2, decerr seed 1, o3 seed 2, reset_mid seed 2) the traces first differ at clock 374 to 377 in an input that
the testbench drives (RREADY, BREADY or WVALID), while every DUT output up to that clock matches. decerr then
ends at clock 5,621 against 5,585 for the RTL, reset_mid at 34,893 against 35,128, and the other two at the
RTL's clock. The AXI master's four channel processes share a random generator and the count of released W
beats, and Verilator runs them in a different order in the two builds (AW, W, AR, then the ready process for
the RTL, and the reverse for the netlist). A clock in which several of them act therefore gives different
stimulus, so on these lines the differences come from the testbench and not from the netlist.

## Known issues

Tests marked known in the test lists run in every CI run, and their failure does not fail it.

- mixed (48 banks, depth 32) measures 77.55% data-bus use against the 80% target. The read splitter is in
  order and shared by both pseudo-channels, so when one pseudo-channel's read queue is at its AXI limit the
  splitter stops and the other pseudo-channel gets no reads (about 47% of clocks in a probe run). The slot
  monitor puts PC0's empty slots under bank group (11.8 points of all slots), turnaround (4.0), row miss (3.7),
  no candidate (2.9) and tRCD (2.0). The best figure measured was 79.5%, on the row-candidate change before the
  write-batch rule was merged beside it. A staging FIFO per pseudo-channel after the splitter, which holds a
  chunk while an older chunk of its ID waits in the other FIFO, would remove the stall, and is not built.
- gather (48 banks, depth 32) measures 24.6% of peak against the 30% target, at 0.49 ACT per clock per
  pseudo-channel and 0.98 AR accepted per clock (ARREADY low in 1.6% of clocks). One AR per clock caps gather
  at 25% of peak through the required port (design review B1). At 16 banks and depth 8 the eight read entries
  per pseudo-channel hold it lower.
- 400 MHz for the whole block is shown by synthesis only. The unit layouts of make pnr keep 40% of the clock on
  each port of the unit, so the layouts of two units can together grant a path between them more than the
  clock, and no layout of the assembled block, or of its crossing paths, has been run.
- The unit layouts pad every short input path for hold (see the layout section), so their instance counts
  and areas overstate what the assembled block needs, and the hold slack at BC is 3 to 9 ps on most tops,
  thin against the 10 ps repair margin. A layout run with the launching clock's insertion delay counted in
  the input minimum delay would ease a port delay, so it has not been done.
- The whole of make pnr was not run in one command on this release. Each top was laid out on its own with
  make pnr-<top>, and rsd_sched was not laid out again (see the layout section). make gate was not run on
  this release either.
- rsd_rq cannot be laid out whole on a 24 GB machine: its detailed routing was killed at 19.9 GB, less than
  half way through the first pass. It is laid out as rsd_rq and rsd_rq_buf, which moves the paths between
  the two onto unit ports with the budgets of the SDC.
- make pnr-rsd_rq_buf has no finished layout. With 48 macros and 5,350 pins its core cannot shrink much
  (at 45% utilization the pins do not fit the perimeter, and at 40% the power grid cannot repair its channels
  between the macros), so it is planned at 30%. The first run, with the setup repair at zero, ended global
  routing 52.9 ps short of setup on the return-tag inputs, whose paths share macro pins with the hold buffers
  of the read data, and was stopped in detailed routing. The second, with a setup margin of 100 ps, passed
  global routing at +98.0 ps setup and +19.4 ps hold. Its detailed routing (13.9 GB with two threads) went
  from 16,108 violations after the first pass to 5,848 after the second and 5,138 after the third, and was
  stopped for time in the fourth, so make pnr-rsd_rq_buf, and with it make pnr, does not yet pass.
- Verilator evaluates the platform's UDP flop models with blocking writes, so a flop could take the value its
  neighbour loads on the same edge. The gate-smoke build therefore reads the nine ASAP7 flop cells from
  dv/gate/asap7_seq_cells.v, written with nonblocking writes, and only the combinational cells from the
  platform. make gate-reset in Icarus uses the platform's models throughout, and an Icarus run of the
  netlist against its RTL gave identical command and handshake traces with either set of flop models (writes
  only).
- A gate-level run of a test line in which the AXI master draws random ready or idle clocks, or lets W lead
  AW, cannot be compared clock for clock with its RTL run, because the master's channel processes share state
  and their order differs between the two Verilator builds (see the gate-level checks above). A generator and
  release count per channel would make the stimulus independent of that order, but it would also change the
  stimulus of every random line and so the measured figures, which have not been rerun.
- In a 16-bank, depth-8 build with --x-assign unique and --x-initial unique, run with +verilator+rand+reset+1
  (every variable starting at one), a_copy_wait of rsd_rmw_formal_props fails at the first clock edge on smoke
  and six other short lines, although rst_n is low and the property is disabled in reset. The top-level models
  of make test are built without these options, so no listed test runs this way. The cause, whether
  the sampled value of rst_n at the first edge or the checker itself, is not found.
- While a refresh debt is out of range (tREFI too short for refresh), forced refresh yields and no age bound
  applies, but ERROR.AGE_BOUND does not list that case by name. It is set there because no tick count closes
  the sum that gives S, which holds for the tREFI values tested (34 and 100 to 180 slots) and is not shown for
  every such setting. The device model checks debts against -8 to +8 and models neither the +15 ceiling nor
  the yield, so case_debt_past_limit turns its debt check off.
- case_age_forced_chain and case_age_forced_chain_rfcab set the cap from the S of the age model, which the
  forced-burst term raised, so on the RTL before that repair the entries do not turn urgent and both cases
  pass there. With the cap set from the former S, case_age_forced_chain failed on that RTL (a write of bank 15
  past the cap on seeds 1 to 3), and forced_burst of the rsd_sched bench and case_update_ctrl_urgent fail on it
  as they stand. case_update_after_fallback passes on the RTL before the repair, because the repair there is
  to the derivation and the PHY model's bound, not to the block.
- Both programmed timing sets of the registers test give no age bound, because one chunk needs more than 30
  clocks of a read/write window there, so the age checker checks no wait of that test after its first traffic
  phase.
- Four steps of S are argued in doc/interface.rst and not proven or tested on their own: the three clocks of
  pipeline lag in Q, the chunk count, the claim that a window with an extension completes two chunks of its
  direction, and the pace of a forced burst (T), which was worked from the refresh unit's pipeline and a small
  model of it, not proven. H is counted from the bank's last ACT, which can go out a few clocks after the tick
  that forces the bank, and no formal property states that an urgent ACT never reaches the row slot in a clock
  of the other direction's mode. The step that every rule holding an entry back points at an entry accepted
  earlier, with a read-merge-write read taken as accepted with its write, and the step that the reads a write
  waits for, its read-merge-write read included, are among D read chunks, are argued from the rules of
  rsd_rq and rsd_sched_state and not proven. sched_pre proves only that the oldest urgent entry of a direction
  gets its PRE beside a younger urgent hit that waits for a hazard. A write that merges into an entry after an
  earlier entry's auto-precharge closed its row can cost one more row opening than S counts, and under the closed policy a read
  whose last columns wait for a forwarding copy keeps its row open without auto-precharge.
- A write chunk with a partial column waits at the queue port until more read entries are free than
  read-merge-write reads are owed, and a read offered after a partial chunk waits about five clocks for that
  chunk's read-merge-write read (fair_reads and fair_partials bound both at 200 clocks). With RMW_RESERVE at 1
  and a read stream holding every other read entry, partial writes queue for the one reserved entry. A form
  of fair_partials that sent the next partial write without waiting for the last one's read-merge-write read
  saw B 411 to 649 clocks after AW at 48 banks on the RTL before these rules, and it has not been run since.
  The specification sets no bound on that wait.
- rsd_rq_age keeps an order for two allocations in one clock, and rsd_rq_alloc a next pick for a read and a
  read-merge-write read taken in one clock. Neither is used now that the two never share a clock (asserted by
  the rsd_rq checker), so those lines (rsd_rq_age.v 92 to 94, rsd_rq_alloc.v 152 to 154) stay uncovered.
- The node-count function of rsd_axi_rob_select (lines 27 to 30) runs only at elaboration, when it sizes the
  select tree, so make coverage counts its three lines as not run. They have no exclusion.
- A write chunk with a partial column never merges, so sub-column writes to one chunk each take a write entry
  and a read-merge-write read. No measured figure uses partial writes, and the cost has not been measured.
- During a self-refresh entry step 1 pays by REFab while more than 40 banks owe refresh. The 40 is fixed at
  build time from the default tRFCab and tRREFD and does not follow the timing registers, and the
  specification does not say so.
- The fixed PHY update ack figures (516, 608 and 800 clocks at 16, 32 and 48 banks) come from the two worst
  cases of the derivation, every forced bank paid by REFpb or every bank by REFab, and hold at the default
  timing set or with tRAS, tRP, WR to PRE, tRFCpb, tRFCab and tRREFD no longer and tREFI no shorter. A window
  in which forced REFpbs are followed by a fallback REFab before the ack, and a wait that holds more than one
  tick, are not derived on their own. The tRFCpb term
  assumes the refresh chains of different banks run side by side, which is argued in doc/interface.rst and
  not proven. A self-refresh entry can fall due during an update quiesce. The PHY model fails an SRE in any
  clock with phy_update_req set, and case_sr_update_race, which makes entries fall due by idle timeout and
  by SR_REQ throughout PHY and controller updates, passes with that check at both sizes. Whether an entry may
  issue between a controller update falling due and ctrl_update_req is not specified, so the case only
  counts such SREs.
- The age bound is proven in steps, not as one chain. rq_age proves the ages and urgency of rsd_rq by
  induction. Under harness constraints the scheduler jobs prove the mode dwell, a column for a ready urgent
  entry within 4 clocks, the ACT of an urgent entry's closed bank within 3 clocks, the PRE of an urgent row
  miss within 3 clocks (also at 16 banks with refresh), and the delay that refresh adds. The ten jobs on the
  sched_issue harness also prove a_urgent_act and a_urgent_column, which serve the oldest urgent entry of a
  direction ahead of the urgent entries of other bank groups, with the channel stop and held column positions
  kept off and refresh present in three of them. bank_ready and bank_ready_skew prove every flag of rsd_bank
  set as soon as the timing allows. Summing the steps to S rests on the specification's argument
  (dv/formal/README.rst). pc_joint runs rsd_rq with its data buffers, rsd_sched and rsd_bank together at 4
  banks and depth 4 and proves legality, the mode and urgent order rules and the hit bits and age order of the
  queues, with refresh, initialization, updates and RMW held off, but not the age bound: S is at least 448
  clocks, beyond a bounded run, and induction needs a ranking invariant for the oldest entry of each direction
  that has not been written. No proof covers the order among the younger urgent entries, nor their columns
  going ahead of non-urgent ones of other bank groups (the urgent pool of rsd_sched_group). With RMW held off
  in pc_joint, the port rules that allocate a read-merge-write read before every later read are asserted by
  the rsd_rq checker in simulation and not proven.
- Reads of one column are not ordered against each other, so where several RDs with the same data can have
  served a read chunk, the age checker measures it to the latest of them, and where a forwarding copy is
  possible, to its R offer. Such a wait is measured long, never short, and it includes the R drain and any R
  backpressure. WRs are matched in the AW order of their column, but where identical data leaves open which
  WR served a chunk, the chunk is taken as served by the earliest WR that can have served it, which can
  shorten its measured wait (case_identical_data).
- The device model's REFpb order check compares only banks at the forced level, because below it an idle bank
  goes first and idleness cannot be seen at the port. The rsd_ref bench checks the whole order.
- The slot monitor puts an empty slot under the cause of the queued column that got furthest, so indirect
  effects, such as a refreshing bank holding up the in-order queue, appear under other causes.
- After a reset the controller forgets refresh it pulled in, so the REFab entries of the default table can
  take a bank that the DRAM still counts as pulled in below -8. init_skew and reset_states turn the device
  model's debt check off from each reset to READY for this reason.
- A pseudo-channel enters self-refresh only while the whole AXI port has nothing outstanding, because the
  pseudo-channel of a request is known only after its split. Traffic to the other pseudo-channel, or R and B
  responses the master holds back, keep it out of self-refresh.
