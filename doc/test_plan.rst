Test plan
=========

Resende-HBMC is verified at the top level by one SystemVerilog testbench. An AXI master and an APB master drive
the block, a C reference model over DPI predicts every response, and a PHY and HBM3 device model checks each
command against the timing set and stores the data. Bound checkers carry the concurrent assertions of the
units, and the hardest units also have benches of their own under dv/unit.

Every test runs on fixed seeds from three lists, each line naming the test, the bank count, the queue depth,
the seed and a cycle limit:

- dv/tests/tests.list holds the traffic, ordering and reset tests and the design review cases O2 to O5.
- dv/tests/ctrl_tests.list holds initialization, registers, refresh, self-refresh and PHY updates.
- dv/tests/cases/cases.list runs the directed cases of dv/tests/cases, one corner case or model finding each.
- dv/tests/sweep.list runs smoke, random, reset_mid and refresh_hot at 32 banks with depth 16 and at the
  corners 16 banks with depth 32 and 48 banks with depth 8.

Features and tests
------------------

We list the features in the order of normal operation first. A test named case_X is dv/tests/cases/X.case.

=============================== ======================================================================
Feature                         Tests
=============================== ======================================================================
AXI bursts, sizes and strobes   smoke, bursts, partial, random
Address map and decode errors   decerr, registers
Per-ID read order               random, raw_order, o5, case_model_o5
Outstanding limits              outstanding, case_reset_full
Dual-slot FR-FCFS scheduling    stream, mixed, random, case_slots_one_group, case_faw_full
Write drain and turnaround      mixed, random, case_model_o3
Age cap                         random, update_phy, update_ctrl, refresh_forced_hit, case_age_cap_starve,
                                case_urgent_partial, case_update_back_to_back, case_ctrl_update_forced,
                                case_identical_data, case_same_group_below, case_age_group_partners,
                                case_age_urgent_hits, case_age_closed_hot, case_age_refresh_spacing,
                                case_age_refresh_spacing_open, case_age_urgent_reset_cap,
                                case_age_urgent_raised_cap, case_age_reset_bound, case_age_forced_chain,
                                case_age_forced_chain_rfcab, case_age_window_served,
                                case_age_window_long_trcd, case_age_rmw_rank,
                                case_age_rmw_rank_late, case_age_rmw_rank_merged and the age
                                checker
Read/write mode and watermarks  case_mode_no_urgency, case_mode_watermark_full_reads,
                                case_mode_write_drain, case_mode_row_order, case_age_window_served,
                                case_age_window_long_trcd
Forwarding and merging          raw_order, o2, o3, case_model_o2, case_model_two_copies, case_model_o3
Read-merge-write                partial, case_model_o1, case_model_rmw_order, case_rmw_reserve_chain,
                                case_partial_vs_read, case_rmw_reserve_full, case_age_rmw_rank,
                                case_age_rmw_rank_late, case_age_rmw_rank_merged, case_age_rmw_gap,
                                case_age_rmw_gap_next, case_age_rmw_merge_writes,
                                case_age_rmw_merge_reads
Stale scheduler candidates      case_model_stale
Partial writes under load       age_partial, fair_reads, fair_partials
Refresh and temperature rate    refresh_hot, refresh_step, refresh_forced_hit, case_refresh_hit_stream,
                                case_refresh_forced_pre, case_refresh_open_banks, case_debt_past_limit,
                                case_temp_low_threshold, case_age_forced_chain, case_age_forced_chain_rfcab
Self-refresh                    self_refresh, sr_rules, sr_race, reset_sr, case_sr_entry_sweep,
                                case_sr_update_race, case_sr_exit_interval
Initialization table            init_default, init_table, init_skew
PHY and controller updates      update_phy, update_ctrl, case_update_back_to_back, age_random,
                                case_sr_update_race, case_ctrl_update_forced, case_ctrl_hold,
                                case_phy_in_ctrl, case_due_in_phy, case_update_unforced,
                                case_update_ctrl_urgent, case_update_after_fallback
Registers and counters          registers, counters, case_tras_short
Reset                           reset_mid, first_cycle, reset_first, reset_full, reset_sr, reset_states,
                                case_reset_full, case_reset_mid_states
=============================== ======================================================================

Control tests
-------------

The tests of dv/tests/ctrl_tests.list take their expected values from the specification and the register
header, never from the design. The device model behind each pseudo-channel checks every command against the
timing set and keeps each bank's refresh debt from the commands it sees and the tick rule of the specification.
Besides the debt limit it fails a REFpb that leaves a bank below -7, because only a REFab may take a bank to -8.
A test that writes timing registers hands the values it wrote to the device models with the write that sets
INIT_START, and the models then check each limit at its programmed slot count.

=============== =========================================== ==================================================
Test            Stimulus                                    Checks
=============== =========================================== ==================================================
init_default    Default table, PHY training longer than     Default entries (a wait of 149 clocks, PREA, a
                INIT_START, requests waiting on the port    wait of 6, MRS0 to MRS6, two REFab), exact table
                                                            spacing, INIT_BUSY, READY, mode registers, data
init_table      A table with waits of 200 and 9 clocks,     Each command entry in clock R + 3 plus the waits
                INIT_LEN of 5 and entries past it           before it, or later only where the timing set
                                                            holds it, nothing past INIT_LEN, the lock
init_skew       A table of REFab, PREA and MRS entries      Each command entry exactly once per PC and in
                close together with waits of 0 to 7, run    table order, no other row command before READY,
                after power-up and after four resets that   MRS only from the table, mode registers, data
                land behind a REFpb or a WR of one PC
registers       Reset values, every pattern and every byte  Read-back, PSLVERR, locks, a byte lane with a
                strobe pattern on every writable register,  clear strobe changes nothing (including the W1C
                CTRL and ERROR without byte 0, two          bits of ERROR and the CTRL bits), irq, and every
                programmed timing sets under closed-page    programmed limit at the device model, whatever
                and open-page traffic with a self-refresh   the other registers hold
refresh_step    Open-page row hits on every bank, so        Debt of every bank within -8 to +8, no
                refresh is postponed to the forced level,   DEBT_LIMIT, STATUS rate fields, each REFpb to the
                sensor steps from 1x to 4x and 2x to 4x     highest-debt bank among those that owed refresh
                late in an interval                         and could take it (from the debts five clocks
                                                            before the REFpb), data
sr_rules        SR_REQ with requests for one PC, requests   No SRE with a request handshaked two or more
                inside tXS, the idle timeout, and requests  clocks earlier still outstanding, debt paid at SRE
                swept through entries that pay postponed    (a tick in the last three clocks may leave 1),
                refresh                                     only SRX in self-refresh, tXS, the other PC stays
                                                            in self-refresh, re-entry with SR_REQ set, SRE no
                                                            earlier than SR_IDLE after the last busy clock
reset_states    Reset during the table, a PHY update, a     APB in the first clock after each reset, no
                controller update, a self-refresh entry     update handshake and no AXI ready before
                and inside tXS, with requests waiting on    INIT_START, the table once per PC after each
                the port across each reset                  reset, data of the requests accepted at READY
age_random      Random traffic with idle gaps in three      No wait at the age cap (age checker), AGE_CAP
                phases (reset timing set, a drawn set no    and DEBT_LIMIT clear, at least one SRE per PC,
                slower than it under a drawn row policy,    one PHY update and one controller update in each
                4x refresh), PHY updates with drawn holds   phase, data
                and read latencies, UPDATE_INTERVAL of
                3,000 to 8,000, SR_REQ pulses, SR_IDLE
=============== =========================================== ==================================================

init_skew and reset_states switch the device model's debt check off from each reset to READY. The controller
forgets pulled-in refresh at a reset, and the REFab entries of the table can take a bank that the device still
counts as pulled in below -8. The check is on again from READY.

The register checks of registers before INIT_START take far longer than the two refresh intervals that software
has to end the table after a reset. The test keeps the device model's debt check off during them, and then
resets the block and the DRAM model before it sets INIT_START.

refresh_step reports the age-cap error bit without failing on it, because the test aims at the debt bound and
the age cap has tests of its own.

Reset coverage. reset_mid and reset_first reset in mid-traffic, reset_full with full queues, reset_sr and
reset_first during self-refresh, and reset_states in the other states listed above. case_reset_mid_states resets
with traffic queued at the port inside tXS after an SRX that a request started, during an acknowledged PHY
update, and twice during the table (in its first wait and between its two REFab). first_cycle, reset_first,
reset_full, reset_states and case_reset_mid_states each present an APB access in the first clock after the reset
and AXI requests that are accepted in the first clock of READY.

Updates and self-refresh. case_sr_update_race makes a self-refresh entry fall due, by the idle timeout and by
SR_REQ, at every clock from before a PHY or controller update request to well into its ack.
case_ctrl_update_forced makes a controller update fall due one clock after READY, when every bank starts at the
forced level, and then, while read streams hold eight banks of each PC open at the 4x rate, alternately a
few clocks after a refresh tick, when those banks are forced, and up to 16 clocks before one, so that the tick
forces them during the quiesce. Both turn on the runner's ``ctrl_update_check``, which holds every rise of
ctrl_update_req to the acknowledge bound counted from the clock in which the update fell due (see the PHY model
below). For an update that falls due after 8 clocks with no bank forced in the device models,
case_ctrl_update_forced also checks that ctrl_update_req rises within 98 clocks (the 96 of the quiesce, the
start clock and one clock for the runner's count of the due clock), and it requires at least one such update
in which a bank turned forced before the request.

Update overlaps. The PHY model raises ctrl_update_ack in a set clock of the request, and it fails a test that
sets that clock past the first 400 unless the test asks for a long hold. case_ctrl_hold acks four controller
updates in the 400th clock of their request at the 4x rate, each due a little later after a tick, while read
streams keep half the banks near the forced level. The device models check the debt limit throughout and ERROR must show
neither UPDATE_LONG nor DEBT_LIMIT. A hold of 1,200 clocks must then set UPDATE_LONG. The specification gives
no debt bound past 1 us, so the debt check of the device models is off from the 401st clock of that request
to the end of the case.

case_phy_in_ctrl raises phy_update_req at every clock of a controller quiesce and at steps of 12 clocks while
ctrl_update_req is set. The PHY model and the control checker count the ack bound of a request that meets
ctrl_update_req before its ack from the clock after ctrl_update_req drops, as the interface document states
for a request raised in the quiesce or while ctrl_update_req is set. Whether a request raised in the quiesce
is served first instead, with its bound counted from its rise, is one switch in the PHY model
(QUIESCE_SERVES_PHY), which is clear to follow that document.
case_due_in_phy makes a controller update fall due at steps of 36 clocks through a PHY update of 398 clocks,
in the clocks around a PHY request and during a train of PHY updates with two-clock gaps. For an update that
is due while a PHY update is open, from its request to the last clock of its ack, and before ctrl_update_req
rises, the runner counts the rise bound of ctrl_update_req from the clock after phy_update_ack drops. This
covers a controller update that a PHY request takes over in its quiesce. The case requires at least eight
updates that waited for a PHY update.

case_same_group_below programs tRRDS and WR to RD of the other group far above their same-group partners and
reads ERROR.AGE_BOUND at AGE_CAP of S - 1 and S, with S from the age checker's model, and then runs reads and
writes to one bank, each chunk to its own row, at the 4x rate under a cap of 9,000 clocks, which gives a bound
at both sizes.

Refresh settings. case_sr_exit_interval clears SR_REQ so that the SRX comes 67 to 187 clocks before the end of
the 1x interval in which the entry began, on an idle block. The device model restarts its interval at the SRX,
so a tick on the schedule from before the entry shows as a pull-in below -7 after tXS. case_debt_past_limit
programs a tREFI of 100 slots, too short for 16 banks to keep up, turns the device models' debt check off, and
clears DEBT_LIMIT every 400 clocks. The bit must read set at the end of every round in which a debt counted by
the device models was outside -8 to +8 from 16 clocks after the clear to 16 clocks before the read, and the
reads and writes issued meanwhile must be answered. case_temp_low_threshold programs TEMP thresholds below the
hysteresis (7 and 64 with 14, and 0 or 1 and 64 with 2) at a sensor of 19 C. Both PCs must show 2x in six
STATUS reads, and an idle bank pulled in to -7 must take one REFpb per 2x interval (780 clocks, within 2).

case_rmw_reserve_full writes RMW_RESERVE at QUEUE_DEPTH and, after a reset, at 63 before INIT_START, and sends
eight one-beat reads of 128 bytes and eight 4-byte writes. Every read must be answered with the model's data
within 5,000 clocks.

The PHY model checks every phy_update_ack, and every rise of ctrl_update_req that ``ctrl_update_check`` hands
it with the due clock, against the per-PC bound of the specification and against the fixed figure of the bank
count. It logs each REFpb and REFab with the debt of its bank and works A, B, K and W of each PC from that log,
so a REFpb below the forced level adds nothing and a REFab issued before clock r adds the rest of its
programmed tRFCab. Where a test programs any of tRAS, tRP, WR to PRE, tRFCpb, tRFCab and tRREFD longer, or
tREFI shorter, than the default set, the bound does not apply, and the model notes the latency without a
check.

case_update_ctrl_urgent (both sizes) draws AGE_CAP from 0 to 64, so every entry turns urgent at once and no
age bound applies, and runs random reads and writes of 128 bytes on 8 to 40 rows while the sensor moves between
80 and 112 C. UPDATE_INTERVAL (300 to 2,500 clocks) and the clock of the PHY's ack (1 to 100 clocks after the
request) are drawn again every 3,000 clocks, and every rise of ctrl_update_req is checked as above.
case_update_after_fallback (48 banks, depth 32) runs the same traffic on 32 to 40 rows at 104 C, so that
refresh falls behind the urgent row commands until the fallback pays by PREA and REFab and some banks stay
forced after it. Every other PHY request rises 1 to 42 clocks after a REFab of a drawn PC, which gives the ack
bound a W above zero.

case_update_unforced raises a train of eighteen PHY updates at 96 C while read streams keep half the
banks of each PC open under the open policy and the other half idle, so that requests meet forced banks and
banks that owe refresh below the forced level, which can take unforced REFpbs in the quiesce. The case requires
a request that met a forced bank and at least six such owed banks in one PC.

case_identical_data sends whole and partial writes of one chunk with the same payload, each closed to merging by
a read of the chunk, so the age checker must match several WRs with identical data to their chunks.

In every top-level run the PHY model fails a command in a clock in which phy_update_ack or ctrl_update_req is
set, and an SRE in a clock in which phy_update_req is set, because an entry issues nothing while a PHY update
holds the channel. The specification gives no clock count for the stop of other commands after the request
rises, so no other command is checked before the ack. The case runner prints how many SREs went out between a
controller update falling due and its request, and how many SRXs between a PHY update request and its ack,
without a limit, because the specification states neither. It also prints how many SREs went out within 4
clocks after a PHY update ack dropped, which shows that case_sr_update_race held entries across updates.

The age cases take their random values from the case runner's own generator, seeded from the line's seed, so
each line replays exactly. ``draw`` gives a symbol a value between two bounds, and ``service`` gives S as the
age checker works it from the registers written so far.

case_age_group_partners programs tRRDL (2 slots) below tRRDS (60) and WR to RD of the same group (4) below that
of the other group (60), so that the registers take the other-group values, and sets AGE_CAP 64 clocks above
the S of the age model. That is above the service time worked from the other-group values (3,390 clocks at
depth 8 and 10,464 at depth 32) and from the same-group values (2,580 and 6,991 clocks), so AGE_BOUND stays
clear. Row misses to two banks per PC, two reads to a write, half of the reads to rows written eight rounds
before, keep both queues full while the age checker measures every wait against the cap. The case adds the
``timing`` operation, which writes a timing register and hands its slot count to the device models.

The two age_urgent cases run reads and whole writes of both directions on a few banks behind read streams, with
every bank starting at the forced level:

- case_age_urgent_raised_cap (48 banks, depth 32) sets AGE_CAP 63 clocks above S before INIT_START, so entries
  turn urgent after 63 clocks and every wait is checked against the cap. It runs at the 4x rate behind a
  row-hit stream.
- case_age_urgent_reset_cap (16 banks, depth 8) keeps the reset cap and programs tREFI to 8,191 slots, where S
  is 1,415 clocks and entries turn urgent after 8,825. Row-miss streams on two banks keep a read of PC0 live
  in every clock, and one whole write at a time goes to a bank of its own, so W stays below the high watermark
  and each write waits in read mode until it turns urgent. No WR may come within AGE_CAP - S - 10 clocks of
  its AW, and it must come within S + 100 clocks after that. The streams start once refresh has pulled the
  idle banks in to -6. At 60 C the ticks are 4,095 clocks apart, so the 11 ticks at most before the last WR
  leave the stream banks and the write bank below the forced level. The case reads their debts from the
  device model before the streams start and after the last write.

Each requires at least one checked wait above the urgency threshold (``expect_age_wait``), a count of waits
checked against the cap (``expect_age_checked``) and the refreshes of the hot bank that its ticks call for,
and then reads ERROR.AGE_BOUND at AGE_CAP of S - 1 and S and at the cap it ran with, which the age checker
compares with its own S as well. case_age_urgent_raised_cap also reads it at caps of 4,096 and 8,192 clocks,
below and above S.

case_age_reset_bound (48 banks, depth 32) keeps every register at its reset value and turns on ``irq_check``
before INIT_START, which fails the case in the first clock in which irq is set. ERROR.AGE_BOUND must read
clear after INIT_START and at the end. Random reads and writes of 1 to 16 beats from 32 IDs on 96 blocks over
every stack run beside a read stream that hits one row of PC0 bank 0, while a read and a whole write to two
other rows of that bank wait behind the stream until they turn urgent. The case requires at least one checked
wait of AGE_CAP - S or more.

case_age_forced_chain (16 banks, depth 8) and case_age_forced_chain_rfcab (48 banks, depth 32) make the
forced burst of a tick land on a bank whose entries are all urgent. Under the open policy with IDLE_CLOSE 511
and the sensor between 96 and 110 C, 32-byte reads to one row of each of banks 8 to 15 of PC0 keep those banks
open for 16 ticks, so they come to the forced level together while the other banks idle. AGE_CAP is then set
0 to 20 clocks above S, and reads and writes of 128 bytes, each to a new row of bank 15, keep up to 22 reads
and 28 writes outstanding (``throttle_reads`` and ``throttle_writes``) while the reads of banks 8 to 14 go on
for about 12 more ticks. The age checker holds every wait to the cap. The rfcab case draws tRFCab from 60 to
120 slots, so the fallback costs less than the forced REFpbs of eight banks and S charges the REFpbs.

case_age_window_served (both sizes) sends 600 reads and writes of 32 bytes at random, 0 to 10 clocks apart, to
two rows of PC0 bank 8 under the open policy at the reset timing, so both directions hold urgent entries and
the mode alternates in windows. The first pass runs at AGE_CAP 0, where the threshold is zero, with
``act_served_check`` on. That check fails a PRE that closes a bank after its ACT and before any column to it,
unless the next row command of the bank is its REFpb or a REFab, and it fails when no ACT was followed by a
column. The second pass repeats the traffic at AGE_CAP equal to S, where the registers give a bound, and the
age checker holds every wait to it.

case_age_window_long_trcd (both sizes) draws tRCD from 70 to 511 slots, AGE_CAP from 0 to 64 and the row
policy, so G is above 30 and the registers give no bound. Forty 32-byte reads or writes at random, 0 to 40
clocks apart, go to the same two rows. Each must complete within a limit that the case works from the age cap
terms at the drawn tRCD, with the forty requests in place of the queue depth (21,120 clocks at 70 slots and
92,724 at 511): reads from AR to the last R beat (``read_limit``), and every response after the last request
(``expect_no_hang``).

Four more cases draw their traffic at random, the last three with ``hot_blocks`` and ``hot_request``, which
draw bursts of 1 to 16 beats that start in a set of hot 128-byte blocks, with a given share of reads, partial
writes and narrow sizes. The first two hold the age cap to settings at which the registers give a bound.

- case_age_urgent_hits sets the open policy and AGE_CAP 0 to 20 clocks above S. Reads of 128 bytes from 16
  IDs keep one row of bank 0 hit, up to 24 in flight, while lone 32-byte writes, partial and whole in turn,
  each to a row of its own, go to that bank every 200 to 900 clocks.
- case_age_closed_hot keeps every register at its reset value except the closed policy, holds the sensor
  between 96 and 115 C, and draws reads and writes on 6 to 14 hot blocks from 56 IDs (35% of writes
  partial, 27% of bursts narrow) with BREADY high half the time and PHY updates of up to 300 clocks every
  200 to 3,000 clocks.
- case_age_refresh_spacing programs tRREFD to 194 slots under the closed policy with AGE_CAP 16,383 and
  IDLE_CLOSE 0 to 8, and case_age_refresh_spacing_open programs tRREFD to 200 slots under the open policy at
  the default cap. Reads and writes on a few rows of every bank keep the row slot busy. With that tRREFD, G
  is above 30 and F above I, so the registers give no bound, and every request must complete. The age
  checker compares ERROR.AGE_BOUND with its own decision on every ERROR read.

The three age_rmw_rank cases (both sizes) release urgent reads and a read-merge-write read of one bank
together. Every timing register keeps its reset value, the open policy runs with IDLE_CLOSE 0 and AGE_CAP
equals S, so every entry is urgent from its acceptance and the registers give a bound. About 3,000 idle clocks
after READY at 50 C let refresh pull the banks in, and a read then opens row 17,333 (A) of PC1 bank 3. During
a PHY update of about 160 clocks we queue, 6 clocks apart, a read of column 7 of row 18,065 (a row miss), a
read of column 7 of row A and two 32-byte writes with partial strobes to that column. When the update ends,
the second write's read-merge-write read, the row miss and the row hit are urgent at once. Both WRs of the
column must reach the port within S + 300 clocks of the writes (``within``), the age checker holds every wait
to the cap, and ERROR must read clear.

- case_age_rmw_rank sends the requests as above.
- case_age_rmw_rank_late sets RMW_RESERVE to 1 and queues QUEUE_DEPTH - 3 reads to rows of their own in PC1
  bank 9 ahead of the two reads, so every entry that an AXI read may take is in use. The first write's
  read-merge-write read takes the reserved entry, and the second one gets an entry only after the release,
  as the bank 9 reads drain one row cycle at a time. A read of the column queued after the second write
  waits for an entry beside it.
- case_age_rmw_rank_merged replaces the second write by a whole write to column 6 of row A and a partial
  write to column 7 of the same chunk, and requires MERGES of PC1 to stay at zero, because a chunk with a
  partial column never merges.

Four more cases queue, during a PHY update with the same settings, the shapes in which a read-merge-write read
could rank behind an entry that waits for it:

- case_age_rmw_gap and case_age_rmw_gap_next queue a partial write to column 7 of row A, then, two or three
  clocks later, a read of that column and a read miss of row 18,100. The RMW read must be allocated before
  both reads.
- case_age_rmw_merge_writes queues only writes: a whole write to chunk 2 of row A, a whole write that
  misses, two partial writes to column 7 of row A, a partial write to row 18,100 and a partial chunk to chunk
  2 of row A. case_age_rmw_merge_reads puts a read of the partial write's column and a read miss between the
  whole write and the partial chunk. In both the partial chunk must take an entry of its own (MERGES of PC1
  stays at zero), and every write must reach the port within S + 300 clocks.

case_tras_short programs tRAS to 0, 1 and 2 slots under each row policy in turn and sends about 200 reads of
32 bytes, then reads mixed with writes, to two rows of each of two banks, at most 40 outstanding. Every
request must be answered, and a request left without an answer ends the run at the line's watchdog.

Partial writes under load
-------------------------

Three tests of dv/tests/tests.list load read-merge-write at the age bound and at the queue ports.

=============== =========================================== ==================================================
Test            Stimulus                                    Checks
=============== =========================================== ==================================================
age_partial     Open policy, IDLE_CLOSE 0 and AGE_CAP 0 to  No wait at the cap (age checker), ERROR.AGE_CAP,
                20 clocks above the S of the age model, so  DEBT_LIMIT and UPDATE_LONG clear, at least one RMW
                every entry turns urgent almost at once.    read and one merge counted, data
                Reads and 32-byte writes on 1 to 3 columns
                of 2 to 4 rows in each of 2 or 3 banks per
                PC: 40% column reads, 10% chunk reads, 30%
                partial column writes, 10% whole column
                writes and 10% whole chunk writes, in 60
                bursts with idle gaps of up to 4,000 clocks
                and PHY updates of 10 to 300 clocks
fair_reads      Partial column writes stream to two rows    Every read's last R beat within 200 clocks of its
                of each bank of groups 0 and 1 of PC0,      AR, half the reads or more meet QUEUE_DEPTH or
                with four waiting at the master, while 160  more writes without B at their AR, ERROR clear,
                single reads go to groups 2 and 3 of PC0,   data
                RMW_RESERVE 2 and then 1
fair_partials   Reads of 32 and 128 bytes stream to two     Every B within 200 clocks of its AW, half the
                rows of each bank of groups 0 and 1 of      rounds or more meet twice QUEUE_DEPTH or more
                PC0, with eight waiting at the master,      open reads, the RMW read of every write on the
                while 120 rounds send one partial column    port, ERROR clear, data
                write to groups 2 and 3 of PC0, then two
                in the last third, RMW_RESERVE 2, 1 and 2
=============== =========================================== ==================================================

The port does not show when a read chunk enters its PC queue, so fair_reads times each read to its last R
beat, which adds its service, and it prints the worst wait to the read's first RD on the PHY port as well. A
write's B follows the acceptance of its chunk, so fair_partials times the acceptance itself. For the same
reason a write without B still waits at the queue port, while an open read can sit in the queue, so the
tests count QUEUE_DEPTH writes without B, or twice QUEUE_DEPTH open reads, as a full port. Each round of
fair_partials waits for the RMW reads of its writes on the PHY port before the next, so the next write finds
a read entry free and waits for the queue port alone.

Checkers and monitors in every top-level run
--------------------------------------------

- rsd_age_checker measures the wait of every chunk from the block's ports alone, with its own copy of the
  timing, AGE_CAP, UPDATE_INTERVAL and hash-mask registers and of INIT_START, taken from the APB writes. It
  counts clocks as the age cap section specifies, leaving out update clocks and each PC's self-refresh from
  the clock after SRE to the SRX clock plus tXS. Its C model works out S and G from its register copy and
  QUEUE_DEPTH, term by term as the age cap section gives them, and decides in every clock whether the
  registers give a bound (AGE_CAP at least S, a tick count of up to 32 that closes the sum, UPDATE_INTERVAL
  zero or at least S, and G at most 30). At the start of every run it works the terms out for the reset
  registers at depths 32 and 8 and fails the run unless they equal the worked example of the age cap section.
  A run fails when a wait reaches the cap. A wait that runs through a clock without a bound, from its
  earliest acceptance to its end, is left out and counted as exempt, because the specification promises
  nothing for it. In registers this covers the cap of 16 set to raise the error bits and both programmed
  timing sets, whose G is above 30 (47 and 40 clocks), so no wait of that test is checked after its first
  traffic phase.

  The checker also compares ERROR.AGE_BOUND in the read data of every ERROR read that a test makes with its
  own decision. The bit must read as set once a setting without a bound has stood for 4 clocks from INIT_START
  on and since the last reset or write that cleared it, and must read as clear when no such setting stood
  within 4 clocks before that clear. For 40 clocks after a timing write either value is accepted, because S
  may still follow the old registers. From INIT_START on, the checker notes each clock in which the decision
  changes, with AGE_CAP, UPDATE_INTERVAL, S and G, and at the end it prints S, G, the clocks without a bound
  and the ERROR reads it checked.

  Where a test or case expects a value of ERROR, it takes AGE_BOUND from the same decision
  (rsd_age_bound_expected), and it expects irq as the OR of the expected ERROR bits and ERROR_ENABLE. While
  either value is accepted, the bit is not compared, and neither is an irq that only the bit could raise.

  The port does not show when a chunk enters its PC queue, and the AXI handshake can come long before it
  when the queue is full, so a wait measured from the handshake can pass the cap in a correct design. The
  wait therefore starts at the earliest clock in which acceptance was possible: no earlier than the AR or AW
  handshake or the acceptance of the chunk before it in the same PC and direction, and, for a chunk that
  takes an entry, not before all but QUEUE_DEPTH - 1 older reads (QUEUE_DEPTH older write entries) have
  issued their last column. A read chunk always takes an entry, because only writes merge, and one read
  entry is always kept for read-merge-write. Every term is a lower bound (older chunks whose end is still
  unknown, or that lie more than 256 chunks back, are left out), so the start is never later than the
  acceptance, except where identical write data makes a WR match below ambiguous.

  The wait ends at the column command that serves the chunk's last column. The column commands carry no row, so
  the checker takes the row of the bank's last ACT. A WR is matched two clocks later by its write data. The WRs
  of a column follow AW order and a write entry holds consecutive chunks of its block, so a WR serves the oldest
  unserved chunks of its column up to one whose column image it carries, all handshaked before it, and the
  chunks after the first of that run count as merged. Where several of them carry the same image, the WR could
  end its run at any of them and only the WRs that follow tell which. The checker keeps such WRs open and gives
  each the latest end that the WRs seen so far allow, worked backwards from the newest one, so a later WR can
  move a chunk's end later but never earlier. A WR is settled once the earliest end it can have, worked
  forwards, equals that latest end, or once the age cap has passed since it. A chunk that the open WRs leave
  ambiguous is taken as served by the earliest WR that can have served it, which can shorten its measured wait.
  A WR fails the run only when no assignment of the open WRs to the waiting chunks exists.

  A read chunk is matched when its first R beat is offered. A column it touches can have been served by any RD
  to that column after the chunk's earliest acceptance whose read data reached the port by the offer and
  equals the beat's bytes, or by a forwarding copy if a write chunk of the column is still open or was served
  by a WR after that acceptance. The specification orders a read against the writes of its column, which the
  data and the copy rule follow, but it leaves the reads of one column free against each other. The match is
  therefore exact where a single RD qualifies, and that RD is then kept from every later chunk. Where several
  RDs qualify, the column is measured to the latest of them, and where a copy is possible or no RD qualifies,
  to the R offer, which adds the R drain. A read wait is never measured short by this. For the acceptance
  bound above, a read chunk leaves its entry no earlier than the earliest RD that qualifies for each column,
  or its own earliest acceptance where it ends at the R offer. A write chunk fails as soon as its wait reaches
  the cap while no open WR can have served it, and a read chunk fails at its R offer. At the end the checker
  prints per PC how many read chunks ended at the R offer and how many at the latest of several RDs.
- refresh_hot and refresh_forced_hit print refresh_stall_clocks per PC, the clocks in which a bank with a
  waiting chunk (from its earliest acceptance to its last column, as above) is within tRFCpb of a REFpb. The
  figure is a measurement only.
- rsd_init_checker fails when a table request to a PC is held for more than max(1, h(T) - 2) clocks, with T
  the largest of tRFCab, tMRD, tRP and six slots, when a PC acknowledges a table command it was not asked for,
  or when the request changes before its acknowledge.
- rsd_sched_checker checks the row policy on every column command. Under the closed policy (0 or 3) a column
  must carry auto-precharge when no view of its entry's pending columns over the last four clocks holds a
  column that has not been granted in the last six, and must not carry it when every such view holds one.
  Under the open policy no column carries it.
- rsd_sched_pre_props counts the wait of the oldest urgent entry for the PRE of a row that it misses. A younger
  urgent hit of its direction does not hold the PRE, and an older urgent entry with a column still to issue
  that hits the row does. It also fails a forced refresh request that is legal in one clock and not on the
  row slot in the next.
- rsd_sched_hold_checker fails when a column command names the bank of a forced PRE request in the clock
  after that request, or any bank in the clock after a forced PREA request, because a forced refresh keeps
  column commands away from its banks. It is bound into the rsd_sched bench as well.
- rsd_sr_checker fails on an SRE in clock t while a request handshaked at the AXI port in clock t - 2 or
  earlier is still outstanding.
- rsd_slot_monitor counts every empty column slot of each PC under one cause (channel stop, no candidate,
  refresh, row miss, tFAW or tRRD, turnaround, bank group, other). stream, mixed and gather print the
  breakdown and fail unless the causes add up to twice the clocks less the RD and WR that the device model
  counted. The monitor reads RTL state, so it only measures and decides no correctness check.

Unit benches
------------

=========== ======================================================================================
Bench       Cases added with the fixes of the built design
=========== ======================================================================================
rsd_ref     rate_step (steps 1x to 4x, 1x to 2x and 2x to 4x late in an interval, eight banks at
            debt 5), fallback (at 16 and 48 banks, with every legal unforced refresh granted, row-hit
            streams that hold 8 banks open give no REFab and at least 80 forced PREs in 30,000 clocks,
            and streams that hold 9 banks open give at least 8 REFab in 30,000 clocks), priority (class,
            then highest debt, on every REFpb and PRE), busy_pref (two banks owe one, the busy one of
            lower index waits, and a forced busy bank goes ahead of an idle owed one), sr_race (a
            handshake in the clock an SRE is requested), long_rrefd (idle banks with tRREFD of 97
            clocks at the 1x rate: every debt stays within -8 to +8), with the tick rule modelled in
            the bench
rsd_init,   init_skew (the two PCs acknowledge table entries 1 to 7 clocks apart), strobes (every
rsd_csr     strobe pattern on every writable register), exact table spacing in every test, service (S
            and the threshold against values worked by hand for the default set and the programmed
            sets A to L at depths 8 and 32, among them sets D and E with same-group limits below their
            other-group partners and tCCDL below one clock, sets whose ticks no count closes and sets
            H10 and H11 at the edge of the window reach, a threshold of AGE_CAP - S with AGE_BOUND
            clear and irq low from INIT_START on at the reset registers, and AGE_BOUND for a short cap,
            a short UPDATE_INTERVAL and a chunk that does not fit a window), and the threshold against
            the bench's own S in every clock. ctrl_forced (banks turn forced at random while controller
            updates fall due every 300 clocks: each update starts only after a clock with no bank
            forced, and ctrl_update_req rises within 96 clocks of its start), ctrl_hold
            (ctrl_update_req held 399, 400, 401 and 452 clocks, and UPDATE_LONG for the last two only),
            phy_in_ctrl (PHY requests in controller quiesces and while ctrl_update_req is set: each
            waits for the whole controller update, with its ack bound counted from the clock
            ctrl_update_req drops)
rsd_bank    timing sets skew (tRC below tRAS plus tRP), zero (limits of 0 and 1 slot), wide (sums past
            511 slots) and random, and a PREA after reset that starts tRP on every untouched bank
rsd_sched   short_ras0, short_ras1 and short_ras2 (tRAS of 0, 1 and 2 slots on four rows of two banks
            under the closed, open and adaptive policies: every entry is served within the watchdog,
            and the timing checker holds tRAS to the programmed value), forced_burst (bursts of eight
            forced refreshes of random banks 390 clocks apart, every entry urgent 20 clocks after it
            is queued under the closed policy: at least 100 forced PREs or REFpbs are legal while an
            urgent entry waits for an ACT to another closed bank), rcd_livelock (40 single-column
            reads and writes, 0 to 40 clocks apart, to two rows of one bank with tRCD at 80 slots,
            urgent after 20 clocks: every entry is served, and a row opened for the oldest urgent
            entry of either direction is not precharged while that entry has a column pending), rcd_sweep
            (rcd_livelock at eight tRCD values from 70 to 511 slots and one drawn from that range,
            each after a reset, with the row policy taken in turn), late_act (the same traffic at the
            default tRCD with gaps of up to 6 clocks: at least 20 urgent ACTs 20 clocks or more into
            their mode). Every test fails a forced request that is legal in one clock and not
            acknowledged in the next.
PHY model   the ack bound of a request 20 clocks after a REFab (the rest of its tRFCab as W), 10
            clocks for each forced REFpb, nothing for an unforced REFpb, and no check where tRFCab is
            programmed longer than in the default set
rsd_rq      age_hold and age_count (urgency and the age-cap error against the bench's own count),
            reserve_depth and reserve_max (RMW_RESERVE at QUEUE_DEPTH and at the widest value of the
            port: AXI reads keep flowing beside partial writes and never hold more than one entry),
            rmw_first (every read accepted after a partial write is allocated after its RMW read, the
            age matrix ranks the RMW read older, and it turns urgent in the clock its write does),
            partial_stream (a read offered beside a stream of partial writes is taken within 20
            clocks), read_stream (a partial write offered beside a read every clock is taken within 37
            clocks), random_reserve (random traffic with a reserve of 1 and a slow drain: free read
            entries never fall below the RMW reads owed), o1 (a read offered behind a partial write
            is held until that write's RMW read is allocated)
=========== ======================================================================================

Formal proofs
-------------

make formal runs every SymbiYosys job of dv/formal, and dv/formal/README.rst gives each harness, its
environment and its lemmas. A job passes only on PASS.

=============== =========================== ====================================================================
Job             Unit                        Property
=============== =========================== ====================================================================
bank_legal      rsd_bank, 4 banks           every command legal against the timing rules, small timing set
bank_groups     rsd_bank, 16 banks          the same with four bank groups
bank_timing     rsd_bank, 4 banks           the same at the default slot counts
bank_skew       rsd_bank, 16 banks          the same with a timing set that breaks the usual relations
rmw_order       rsd_rmw, depth 4            RMW allocation order, one read per write, copies within 4 clocks
axi_rob         rsd_axi_rob, depth 4        per-ID pick order, heads, carried fields and error slots, and a
                                            complete head is picked within 11 clocks with the drain enabled
axi_rob_cover   rsd_axi_rob, depth 4        the axi_rob harness reaches the list shapes (cover, depth 10)
rq_age          rsd_rq_age, depth 4         ages, urgency, the age-cap error and the age matrix
sched_mode      rsd_sched, 4 banks, depth 4 an urgent entry waits in the other mode for at most 32 + E clocks,
                                            a mode stays past its dwell for at most E clocks in which both
                                            directions wait, and its own mode is left only after a full dwell
sched_issue     rsd_sched, 4 banks, depth 4 a ready urgent read that is first in order issues a column within 4
                                            clocks, with no refresh and no urgent write, and the order
                                            properties of rsd_sched_order_props
sched_groups    rsd_sched, 16 banks,        the same with four bank groups, whatever the urgent entries of the
                depth 4                     other groups
issue_write     rsd_sched, 4 banks, depth 4 sched_issue for an urgent write
groups_write    rsd_sched, 16 banks,        sched_groups for an urgent write
                depth 4
row_urgent      rsd_sched, 16 banks,        an urgent read whose bank is closed gets its ACT within 3 clocks
                depth 4
bank_ready      rsd_bank, 4 banks           every flag, per bank and all-bank, is set once its command is legal,
                                            small timing set
bank_ready_skew rsd_bank, 16 banks          bank_ready with the timing set that breaks the usual relations
sched_pre       rsd_sched, 4 banks, depth 4 an urgent read that misses the open row of its bank and is first in
                                            order gets its PRE within 3 clocks
pre_write       rsd_sched, 4 banks, depth 4 sched_pre for an urgent write
pre_groups      rsd_sched, 16 banks,        the PRE within 3 clocks of the last forced refresh request, and no
                depth 4                     unforced refresh from the third clock of the wait
sched_refresh   rsd_sched, 4 banks, depth 4 sched_issue with refresh requests, within 4 clocks of the last
                                            forced request
pre_refresh     rsd_sched, 4 banks, depth 4 sched_pre with refresh requests, within 3 clocks of the last forced
                                            request, and no unforced refresh from the third clock of the wait
=============== =========================== ====================================================================

Every proof job proves by k-induction, and axi_rob_cover is a cover run. Of the scheduler half of the age bound
the mode is proven (sched_mode, with every input of rsd_sched free except tRCD and tCCDL, which keep their
values after reset), and the column issue of a ready urgent entry (sched_issue, sched_groups, issue_write and
groups_write), the ACT of an urgent read whose bank is closed (row_urgent), the PRE of an urgent entry that
misses an open row (sched_pre, pre_write and pre_groups), and the delay that refresh adds to the column and
PRE waits (sched_refresh, pre_refresh and pre_groups). bank_ready and bank_ready_skew prove that the bank
flags are set as soon as the timing allows. The sched_issue harness jobs also prove that the oldest urgent
entry gets its ACT or its column three clocks after the queue state when its bank allows it, which
rsd_sched_order_props asserts in every simulation. The chain from urgency to the last column is not one proof, and
dv/formal/README.rst states how the parts compose into S and which steps rest on the specification's argument
alone. The age checker checks the whole bound in every top-level test.

Coverage
--------

The testbench models of make test carry Verilator line and branch counters and the cover points, so every
test run leaves a coverage data file and no model is built twice. make coverage merges the data of the runs of
all four lists that pass, and runs make test first where a run is missing or older than its model or case
file. A run that fails is listed and fails the target, and a test marked known in its list is left out of the
merge while it fails. dv/coverage/report.py then reads the merged data and fails the target when any of these
holds:

- line coverage of rtl/ is below 90%,
- branch coverage of rtl/ is below 90%,
- a cover point of the table below is absent or was never hit,
- a data file, an RTL file's points or a section of the data is missing, or a line of it does not parse.

A line counts when Verilator places a statement on it, and it is covered when any of its statements ran. A
branch is one arm of an if, a case item or one side of a conditional operator. Note that Verilator measures only
the code that a configuration elaborates, so a generate branch that no listed configuration builds is not
counted at all.

An exclusion is a line of dv/coverage/exclusions.txt with the file, a line or a range, and the reason, for
example ``rtl/rsd_csr.v 140-142 reserved offsets cannot be reached with a 12-bit address``. An exclusion without
a reason, or one that matches no measured line, fails the target. An excluded range takes its lines out of the
line count and every branch arm whose statements all lie in it out of the branch count.

make coverage measured 99.8% of lines (1,937 of 1,940) and 99.4% of branch arms (805 of 810) over the 90
passing runs, with every cover point hit. These arms are not taken:

- rsd_ref flags a debt past -8 or +8 (the debt error and the two clipped levels). Only a refresh failure can
  reach it, and the device model fails such a run.
- rsd_init stops counting a PHY update hold at its maximum, which needs a PHY that holds an update for far
  longer than the time that already raises the update error.
- rsd_bank raises the write-to-ACT limit to the reopen time only when the programmed write-to-PRE time and tRP
  add up to no more than that, and no top-level test programs such a set.

Cover points
------------

The cover points are cover properties in dv/bind/rsd_cover.sv. They are bound to the RTL modules and read
their ports, so internal renames leave them intact, except for the mode switch points, which read the switch
terms inside rsd_sched because the cause of a switch is not visible at its ports. Each point is counted over
both pseudo-channels.

=============================== ============ =============================================================
Cover point                     Module       Hit when
=============================== ============ =============================================================
``dual_slot_read``              rsd_sched    Both column slots carry a RD in one clock
``dual_slot_write``             rsd_sched    Both column slots carry a WR in one clock
``group_consecutive_clocks``    rsd_sched    A bank group takes a column in two consecutive clocks
``one_group_contention``        rsd_sched    Two or more issuable row-hit read columns, all in one bank group
``one_group_both_slots``        rsd_sched    Both column slots issue while the row hits sit in one bank group
``turnaround_read_to_write``    rsd_sched    A WR follows a RD as the next column command
``turnaround_write_to_read``    rsd_sched    A RD follows a WR as the next column command
``write_drain_start``           rsd_sched    The scheduler enters write mode
``faw_full_hits_waiting``       rsd_sched    Four ACTs fill the tFAW window while a row hit is issuable
``auto_precharge``              rsd_sched    A column command carries auto-precharge
``urgent_read``                 rsd_sched    A read entry has turned urgent
``urgent_write``                rsd_sched    A write entry has turned urgent
``mode_register_write``         rsd_sched    An MRS goes out on the row slot
``mode_write_urgent``           rsd_sched    Write mode is entered for an urgent write
``mode_write_alternate``        rsd_sched    Write mode is entered after the dwell with urgent entries both ways
``mode_write_watermark``        rsd_sched    Write mode is entered at the high watermark with reads waiting
``mode_write_no_reads``         rsd_sched    Write mode is entered because no read can issue
``mode_read_urgent``            rsd_sched    Read mode is entered for an urgent read
``mode_read_alternate``         rsd_sched    Read mode is entered after the dwell with urgent entries both ways
``mode_read_watermark``         rsd_sched    Read mode is entered at the low watermark with writes waiting
``mode_read_no_writes``         rsd_sched    Read mode is entered because no write can issue
``forward_copy``                rsd_rq       A read is set to copy its column from a write entry
``write_merge``                 rsd_rq       A write chunk merges into a queued write entry
``held_column_position``        rsd_rq       A column position is held free for a starved copy
``reset_full_queue``            rsd_rq       Reset arrives after a queue had no free entry for 16 clocks
``partial_write_on_read``       rsd_rq       A partial write chunk arrives for a column a queued read has not read
``rmw_start``                   rsd_rmw      A read-merge-write read is allocated
``rmw_merge_copy``              rsd_rmw      Read data is merged into its write entry
``decode_error``                rsd_axi      A burst to an unmapped stack ID
``read_limit``                  rsd_axi      An AR waits with 128 reads outstanding
``write_limit``                 rsd_axi      An AW waits with 64 writes outstanding
``reorder_bypass``              rsd_axi_rob  A chunk links behind the only chunk of its ID as the drain picks it
``refpb_unforced``              rsd_ref      A REFpb below the forced debt level
``refpb_forced``                rsd_ref      A REFpb at the forced debt level
``refab_fallback``              rsd_ref      A REFab from the all-bank fallback or self-refresh entry
``forced_precharge``            rsd_ref      A PRE that closes a bank for a forced refresh
``forced_refresh_busy_bank``    rsd_ref      A forced REFpb goes to a bank that queued requests wait for
``rate_1x``                     rsd_ref      Refresh runs at the 1x rate
``rate_2x``                     rsd_ref      Refresh runs at the 2x rate
``rate_4x``                     rsd_ref      Refresh runs at the 4x rate
``rate_falls``                  rsd_ref      The rate steps down after the sensor cools
``self_refresh_entry``          rsd_ref      The pseudo-channel enters self-refresh
``self_refresh_exit``           rsd_ref      The pseudo-channel leaves self-refresh
``refresh_pre``                 rsd_ref      rsd_ref issues a PRE
``refresh_prea``                rsd_ref      rsd_ref issues a PREA
``refresh_sre``                 rsd_ref      rsd_ref issues an SRE
``refresh_srx``                 rsd_ref      rsd_ref issues an SRX
``init_complete``               rsd_init     READY is set at the end of the table
``phy_update``                  rsd_init     phy_update_ack answers a PHY update request
``controller_update``           rsd_init     The PHY acknowledges a controller update request
``init_table_prea``             rsd_init     A PREA entry of the init table is issued
``init_table_refab``            rsd_init     A REFab entry of the init table is issued
``init_table_mrs``              rsd_init     An MRS entry of the init table is issued
``apb_error``                   rsd_csr      An APB access ends with PSLVERR
=============================== ============ =============================================================

Gate-level checks
-----------------

make gate runs two checks on the whole block, synthesized at the layout size of 16 banks and depth 8, outside
CI. Both read the ASAP7 RVT standard-cell models of the flow's platform folder, except for the flops of
gate-smoke, and the fakeregfile models of dv/models. The netlist top is renamed, and dv/gate/rsd_hbmc_gate.v stands in for rsd_hbmc with the same
parameters, so the testbench instantiates it unchanged. A testbench built for another size stops at time 0.

Verilator inlines every cell of a flat netlist into one module, and its inlining time grows with the square
of that module's size, so a flat conversion of the whole block did not finish. gate-smoke therefore uses
hierarchical Verilation. dv/gate/split_netlist.py writes each module that synthesis kept to a file of its
own, gives modules with identical text one name, and marks every module of 100 cells or more as a
hierarchical block. Verilator converts and compiles each block once and reads only the files that a block
needs from the folder. It takes every output of a block as depending on every input, so it reports
UNOPTFLAT loops at block boundaries in rsd_sched (194 in the 16-bank, depth-8 build) that no flat model has.
It evaluates such a loop again until it settles, and gate-smoke passes with them.

The combinational cells in the Verilator build are the platform's own models, but the flops come from
dv/gate/asap7_seq_cells.v. The platform builds each flop from a sequential UDP, and Verilator 5.052 evaluates
such a UDP with blocking writes in one process per clock, so a flop could load the value that its source flop
loads in the same edge, depending on instantiation order. With the platform's flops, gate-smoke accepted the
write and never returned its B, while the same netlist in Icarus returned it on the same clock as the RTL.
The replacement flops use nonblocking writes and keep the reset and set priority of the platform's cells. A
sequential cell that they do not model is a missing module, so the build stops on it. gate-reset keeps the
platform's sequential models, because it depends on their X behavior.

============ ========== ================================================================================
Target       Simulator  Pass condition
============ ========== ================================================================================
gate-smoke   Verilator  The smoke test of the top-level testbench passes on the netlist (seed 1, 20,000
                        clocks). The bound checkers are left out, because they bind to RTL modules.
gate-reset   Icarus     Every flop starts unknown, rst_n is low from the first clock for 8 clocks with
                        idle inputs, and from the second clock of reset to 200 clocks after it every
                        valid, ready, command and slot-valid output, PSLVERR, irq and both update
                        handshake outputs is 0 or 1
============ ========== ================================================================================
