Design review
=============

The plan was reviewed before any RTL was written. The reviewers worked concrete cases through it, looking
at ordinary operation, at limits, errors and mode changes, and at the budgets. Every fault they could show
is listed below with the fix now in the architecture. A second reading of the fixed plan found four more
cases, and the last table holds the faults found in the built design.

Each case names the tests or runs that cover it. The results of the last run are in the README, and a
case whose covering test is not written yet says so.

Severity is high when the case corrupts data, hangs the channel, breaks a DRAM timing or misses a stated
target, and medium when it costs performance or needs an unusual sequence to show.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 36 20

   * - Id
     - Case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - O1
     - A partial write opens a read-merge-write while no read entry is free. A second partial write to
       the other bytes of the same column cannot merge and takes an entry behind it. An RMW read ordered
       by its own allocation waits for the second write, which waits for the first, which waits for the
       RMW read.
     - high
     - The RMW read takes the place of its write in the order and copies that write's WAW bits, so it
       waits only for writes older than its own.
     - case_model_o1 (top level), o1 of the rsd_rq unit bench, rsd_order and rsd_pipe models
   * - O2
     - A read is set to forward a whole column from a write entry, but a stream of position-0 reads holds
       the read-buffer write port. The write entry drains, is freed and is reused, and the late copy
       returns the new chunk's data.
     - high
     - Each write entry counts the copies it still owes and is not freed before the count is zero. A copy
       that loses its port for a set number of clocks gets its column position held free for one clock.
       A forwarded column counts as issued once copied.
     - o2 and case_model_o2, case_model_two_copies (top level), o2 of the rsd_rq unit bench
   * - O3
     - A write that merges into a younger entry brings columns that the entry had no hazard bits for. The
       merged write then drains ahead of an older read of those columns, and an older write later
       overwrites it.
     - high
     - A merge ORs the hazard bits of the new chunk into the target entry.
     - o3 and case_model_o3 (top level), o3 of the rsd_rq unit bench
   * - O4
     - An urgent entry needs another row of an open bank. Stage 2 offers a row-hit column and the PRE of
       that bank in the same clock, and stage 3 issues both, which breaks tRTP or tWR. A forced refresh or
       the PREA before REFab does the same.
     - high
     - Stage 3 drops a column pick whose bank is the target of the row command of the same clock, and no
       column command shares a clock with PREA, REFab, MRS, SRE or SRX.
     - rsd_sched unit bench, the bank monitor bound into every top-level test, and the device model
   * - O5
     - The only chunk of an ID sends its last beat in the clock that the next chunk of that ID is linked
       behind it. The entry is freed before its successor pointer is read, and the ID hangs.
     - medium
     - A bypass makes the new chunk the head directly. An assertion checks that every non-empty ID list
       has exactly one head.
     - o5 and case_model_o5 (top level), o5_bypass of the rsd_axi unit bench, axi_rob proof

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 36 20

   * - Id
     - Case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - L1
     - With the read queue full, only the reserved entries serve RMW reads. The PC drains its whole writes
       and is left above the low watermark with partial writes whose RMW reads cannot issue in write mode.
       Nothing issues until a read turns urgent.
     - high
     - Mode decisions count only issuable writes, and a write that waits for its fill is not issuable.
       RMW reads go first among reads.
     - partial, case_rmw_reserve_chain and case_partial_vs_read (top level)
   * - L2
     - A reset arrives two clocks after a REFab or just after a WR. Software restarts initialization and
       the table's PREA lands inside tRFCab or tWR. A reset during self-refresh sends PREA to a device
       that is still in self-refresh.
     - high
     - The default table starts with a wait that covers tRFCab and write recovery, and every bank's
       refresh debt starts at the forced level. A reset during self-refresh needs a DRAM reset from the
       PHY, and the memory image is lost.
     - reset_mid, reset_full, reset_sr and case_reset_full (top level)
   * - L3
     - An idle PC pulls every bank in to a debt of -8. Self-refresh entry then issues PREA and REFab and
       every debt reaches -9.
     - medium
     - Pull-in stops at -7, REFab is issued only while every bank is above -8, no pull-in runs while a
       REFab is pending, and self-refresh entry pays only positive debt.
     - case_refresh_idle and refresh_hot (top level), with the device model's debt check
   * - L4
     - At the 4x rate a tick forces refresh, and the PHY then holds three 1 us updates with one-clock gaps.
       The scheduler cannot issue in a one-clock gap, so the debt reaches 9.
     - medium
     - rsd_init lets every forced refresh go out before it acks a PHY update, and the stated ack bound
       grows to cover it: 96 clocks, plus 140 for each REFab, 8 for each REFpb and 64 for each repeated
       REFpb of one bank issued before the ack. A controller update starts only with no bank forced.
     - update_phy, case_update_back_to_back and age_random (top level), with the PHY model's ack check

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 36 20

   * - Id
     - Case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - B1
     - One AR handshake per clock carrying one 32-byte read gives 12.8 GB/s, 25% of peak, so the gather
       target of 30% cannot be met through the required port. Whole-clock rounding of tFAW also capped the
       DRAM side at 28.6%.
     - high
     - None for the port, which the requirements fix. The target stays, the shortfall is measured and
       listed as a known issue. The DRAM side is sized for 0.6 ACT per clock per PC, with tFAW of six
       clocks or less and REFpb counted on the row slot.
     - gather (top level, 16 banks and depth 8), which prints the throughput and the ACT rate per PC
   * - B2
     - Rounding tCCDL of 2.5 ns up to two clocks lets a bank group take a column only every other clock,
       and the mixed case lands near 77% against 80%.
     - high
     - rsd_bank keeps its timers in 1.25 ns slots, and the scheduler keeps a bank group in the same slot
       from clock to clock.
     - ccdl_stream of the rsd_bank unit bench, the stream test of the rsd_sched unit bench, and mixed
   * - B3
     - At the 4x rate, with 64 urgent entries on one bank and all-bank refresh, the service time of an
       entry is about 1,200 clocks against the 2,048 left after turning urgent at half the cap.
     - high
     - The wait is measured from queue acceptance to the last column command. The specification derives
       the worst-case service time S, and an entry turns urgent at the cap minus S. The bound is proven at
       small size and checked in every simulation.
     - case_age_cap_starve and case_urgent_partial, and the age-cap error checked by every case; formal jobs rq_age, sched_mode, sched_issue, sched_groups, issue_write, groups_write, row_urgent, sched_pre, pre_write, pre_groups, sched_refresh, pre_refresh, bank_ready and bank_ready_skew prove the steps of the bound one by one, and the chain of them rests on the specification's argument
   * - B4
     - Masking this clock's stage-3 grants out of stage 2 puts pairing, a 48-way timer mux and the
       oldest-ready tree in one clock, about 3.2 ns against 2.5 ns.
     - medium
     - Grants are registered. Stage 2 offers two candidates per bank group, and stage 3 skips one that
       matches a recent grant. Stage 3 chooses the columns without waiting for the row slot and chooses
       slot 1 for every outcome of slot 0 in parallel.
     - make synth-rsd_sched at 48 banks and depth 32 meets 400 MHz at the slow corner (+222 ps). The worst
       path runs from the refresh request input through the row slot to its acks. The run predates the
       write batch of the mode logic, which has not been timed
   * - B5
     - At depth 8 each column-group RAM holds 2,048 bits and would stay as flops, 32,768 of them in all,
       and the reduced-size layout would carry none of the macros of the full design.
     - medium
     - The RAM wrapper maps the data buffers onto fakeregfile macros at every depth.
     - elab-macros-16_8 of make elab maps the buffers onto macros at depth 8. make pnr-rsd_rq_buf lays out
       the 48 macros of depth 8 through global routing, and its detailed routing has not finished (README)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 36 20

   * - Id
     - Case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - R1
     - Two younger partial writes take both reserved RMW entries. Their RMW reads wait for an older write
       to the same column, whose own RMW read then finds no entry, and the PC deadlocks.
     - high
     - rsd_rmw always serves the oldest write with unfilled partial columns and never a younger one first.
       The reserve is never below one entry.
     - case_rmw_reserve_chain and case_model_rmw_order (top level), oldest_first of the rsd_rmw bench, rmw_order proof
   * - R2
     - Back-to-back PHY updates each wait for forced refreshes before the ack, which can exceed the 96-clock
       ack bound, while acking without them lets the debt pass its limit.
     - medium
     - Forced refreshes still go out before every ack, so the debt limit holds across any run of updates,
       and refresh stops in the clocks before the ack. The specification states the ack bound as 96 clocks
       plus 140 clocks (tRFCab) for each REFab and 8 clocks for each REFpb issued before the ack, with
       tRFCpb for each repeated REFpb of one bank, and the PHY model checks it.
     - case_update_back_to_back and update_phy (top level)
   * - R3
     - A column granted at the end of one clock is still pending in rsd_rq in the next clock and in stage 1
       in the clock after. With only last clock's grant fed back, stage 3 can pick the same WR again and
       issue it twice.
     - high
     - Stage 3 skips any candidate that matches the grant on the port or a grant of the two clocks before.
     - case_model_stale (top level), rsd_sched unit bench, rsd_pipe model
   * - R4
     - A partial write turns urgent and forces write mode, but its RMW read can issue only in read mode, so
       the PC stalls until some read turns urgent.
     - high
     - None beyond L1. A write that waits for its fill is not issuable and does not count for write mode,
       and RMW reads go first among reads, so the RMW read issues in read mode. The directed case shows the
       write completing within the age cap, so the design was left as it is.
     - case_urgent_partial (top level)

Findings in the built design
----------------------------

These cases were found in the RTL after it was built, by review, by unit benches and by the top-level tests.
Each was fixed in the RTL and the specification and has its own test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 36 20

   * - Id
     - Case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - D1
     - Request ages kept counting while a PHY update held the channel, which the specification leaves
       out of the wait. The service time S also left out the write row cycle and the forced PRE, tRFCpb
       and ACT that a tick can put in front of an urgent entry at the 4x rate.
     - high
     - Ages stand still in exactly the clocks of the update handshake and from SRE to the end of tXS.
       S is derived again from the timing set (3,000 clocks), unforced refresh waits while an urgent entry
       needs a row command, and non-urgent columns stay off a bank whose urgent entry needs a PRE.
     - update_phy, update_ctrl, refresh_forced_hit and case_update_back_to_back (top level), the age
       checker bound into every top-level test, age_hold and age_count of the rsd_rq unit bench
   * - D2
     - A rise from the 1x to the 4x rate late in a tREFI interval charged the ticks the shorter interval
       would have owed, and a bank at debt 5 passed +8.
     - high
     - Every tick restarts the interval. A rate that rises below the clocks already run ends the interval
       with one tick, so ticks stay at least one 4x interval apart.
     - rate_step and random of the rsd_ref unit bench, refresh_step and refresh_hot (top level)
   * - D3
     - REFpb went to banks by debt class and then by index, so a bank at debt 4 could go ahead of one at
       debt 5.
     - medium
     - The highest debt goes first and the lowest bank index breaks a tie, in a three-stage registered
       pick whose latency the specification states.
     - priority of the rsd_ref unit bench, refresh_step (top level)
   * - D4
     - A request accepted just before the idle timeout still let SRE go out, and the PC then waited out
       tXS before serving it.
     - medium
     - A request cancels an entry under way. The SRE is gated by the port's outstanding requests, so no
       SRE follows a request handshaked two or more clocks earlier that is still outstanding.
     - sr_race of the rsd_ref unit bench, the bound SRE assertion, self_refresh and sr_rules (top level)
   * - D5
     - One table-entry request served both pseudo-channels, so a PC that acknowledged an entry before the
       other issued it again.
     - high
     - Each PC has its own request, dropped in its own acknowledge clock.
     - init_skew of the control unit bench, init_skew and init_table (top level)
   * - D6
     - A tRC programmed below tRAS plus tRP let an ACT out early after an auto-precharge, limit sums above
       511 slots saturated, and a tRP below three clocks let a stale row hit reach a reopened row.
     - high
     - Every programmed timing is enforced on its own. Each ACT loads the larger of tRC and tRAS plus tRP,
       the sums no longer saturate, and a closed bank stays precharging for at least six slots.
     - skew, wide, zero and random timing sets of the rsd_bank unit bench, the bank_skew proof, registers
       (top level)
   * - D7
     - A wait entry of N clocks held the initialization sequence for N + 1 clocks.
     - low
     - The wait is exactly N clocks, and the specification gives the spacing at the PHY port to the clock.
     - the exact timing checks of the control unit bench, init_table and init_default (top level)
   * - D8
     - S was a constant worked out for the default timing set. A slower programmed set, the read/write
       dwell when both directions hold urgent entries, and an UPDATE_INTERVAL between 1 and S could each
       let a request pass the cap with no error but AGE_CAP to show for it.
     - high
     - The specification derives S from the timing registers, QUEUE_DEPTH and the 32-clock window of the
       dwell, and rsd_csr computes it with adds, maxima and a one-tick-a-clock search. Settings that leave
       no bound set the AGE_BOUND error bit from INIT_START on.
     - service of the control unit bench, the age checker's own S in every top-level test, registers
       (top level)
   * - D9
     - An owed REFpb went to a closed bank while requests for it were queued, which stalled a streamed
       bank for tRFCpb although an idle bank also owed refresh.
     - medium
     - Below the forced level an idle owed bank goes ahead of a busy one. A forced bank still goes
       regardless.
     - busy_pref and priority of the rsd_ref unit bench, refresh_forced_hit (top level)
   * - D10
     - S took only the same-group values of WR to RD and of ACT spacing, and tCCDL as programmed. A
       same-group limit set below its other-group partner acts as the partner, and a tCCDL below one clock
       still leaves a clock between two columns of one bank, so S came out short and the registers
       claimed a bound they did not give.
     - high
     - S takes the larger of each pair and counts tCCDL as at least two slots, in the same stages of
       rsd_csr_age.
     - service of the control unit bench, case_same_group_below (top level)
   * - D11
     - A tick inside the quiesce of a controller update could force up to half the banks, and the quiesce
       then waited for their refresh, which can take hundreds of clocks at 48 banks, while S counted 96
       clocks for it.
     - high
     - A controller update still starts only with no bank forced, and its quiesce then waits for the
       drain alone. Banks forced during it are refreshed after the update.
     - ctrl_forced of the control unit bench, case_ctrl_update_forced (top level)
   * - D12
     - Four gaps in the update rules. Nothing limited the hold of a controller update, yet the debt bound
       relied on it, and a hold of 9,000 clocks at the 4x rate ran 20 banks to debt 9. A PHY request
       raised in a controller quiesce or while ctrl_update_req was set waited for the whole controller
       update, and its ack came 159 clocks after the request against a bound of 104. A controller update
       that fell due during a PHY update waited for it, so its request rose 351 clocks after the due clock
       against a bound of 104. The start rule was one clock off, because the forced flags lag the debts.
     - medium
     - The PHY acknowledges a controller update within 1 us, and a longer hold sets UPDATE_LONG as a long
       PHY update does. A PHY request raised in a controller update, and a controller update that falls
       due during a PHY update, count their bounds from the end of the other update. The quiesce is not
       handed to a PHY request, because its clocks count in the age wait and repeated hand-overs would add
       them without limit. The start rule names the clock before.
     - ctrl_hold and phy_in_ctrl of the control unit bench, case_ctrl_hold, case_phy_in_ctrl and
       case_due_in_phy (top level)
   * - D13
     - Under the open policy a stream of urgent row hits kept its row open for good, because an urgent miss
       could precharge only while no urgent entry of either direction hit the row. A lone write to another
       row of the bank waited 4,406 counted clocks against a cap of 3,794 with AGE_BOUND clear.
     - high
     - An urgent miss may precharge unless an older urgent entry of its direction, with a column still to
       issue, hits the row (or an urgent hit of the other direction while the mode serves it). Younger
       urgent entries keep their columns off the bank until the PRE has gone.
     - urgent_hits_write and urgent_hits_read of the rsd_sched unit bench, case_age_urgent_hits (top level,
       both sizes)
   * - D14
     - The closed policy set auto-precharge on every column, so a chunk of four columns took four row
       cycles, and the all-bank fallback followed nearly every 4x tick under load. S counted one row opening
       per chunk and the fallback once, and a write waited 4,282 counted clocks at the default registers.
     - high
     - Closed page sets auto-precharge on the last column of an entry unless another queued entry hits the
       row, value 3 acts as closed, and S charges the larger of a forced burst and the fallback at every
       tick (see D21 and D24 for the bound at the reset registers).
     - closed_blocked and policy3_random of the rsd_sched unit bench, service of the control unit bench,
       case_age_closed_hot (top level, both sizes), case_age_urgent_raised_cap
   * - D15
     - S counted tRREFD once, but every REFpb of another bank holds the ACT of the waiting bank for tRREFD,
       and forced REFpbs went ahead of urgent row commands. With tRREFD of 194 slots a read waited 22,874
       counted clocks against a cap of 16,383.
     - high
     - S takes Q = max(P, h(tRREFD) + 3) for a closed bank to its ACT in every row cycle, because unforced
       refresh waits only once the urgent need is seen, and the forced burst T charges tRREFD between the
       REFpbs of a tick (D21). With tRREFD of 194 slots the registers give no bound.
     - service sets F to J of the control unit bench, case_age_refresh_spacing and
       case_age_refresh_spacing_open (top level)
   * - D16
     - RMW_RESERVE at QUEUE_DEPTH or above reserved every read entry, so no AXI read was ever answered.
     - high
     - Read entry 0 is never reserved, so the reserve in effect is at most QUEUE_DEPTH - 1.
     - reserve_depth and reserve_max of the rsd_rq unit bench, case_rmw_reserve_full (top level, both sizes)
   * - D17
     - Three faults of the refresh unit. The SRX did not restart the tick interval, so an idle bank was
       pulled in to -8 after an exit. A debt past +15 wrapped to -16, so DEBT_LIMIT read clear and the bank
       got no refresh. A TEMP threshold below the hysteresis wrapped the fall-back level, so the rate
       flipped between 1x and 2x every clock.
     - high
     - The SRX restarts the interval. A tick never lifts a debt past +15, and while a debt is out of range
       each forced refresh starts a yield of 1,024 clocks in which nothing is forced, so requests are
       still answered. The fall-back levels clamp at zero.
     - srx_restart, overrun and temp_low of the rsd_ref unit bench, case_sr_exit_interval,
       case_debt_past_limit and case_temp_low_threshold (top level)
   * - D18
     - With tRAS of 0 to 2 slots the scheduler precharged a row it had just opened, because the queue state
       of a PRE pick did not yet show the hits of the new row, and ACT and PRE alternated with no column.
     - high
     - A PRE goes out only while the queue state one clock newer than its pick still asks for it. No
       timer of rsd_bank changes.
     - short_ras0 to short_ras2 of the rsd_sched unit bench, case_tras_short (top level)
   * - D19
     - The PHY update ack had no fixed bound, because unforced REFpbs could go out before the ack without
       limit, and the PHY model allowed 1,028 clocks at 48 banks.
     - medium
     - From the clock a PHY request is seen, and through a controller quiesce, only forced refresh goes
       out. The ack comes within 516, 608 and 800 clocks at 16, 32 and 48 banks, which the PHY model
       checks on every update.
     - update_forced of the control unit bench, the PHY model in every top-level test,
       case_update_unforced (top level)
   * - D20
     - The unit runs of make synth and make pnr put 40% of the clock on each port, so a path that crosses
       two units combinationally had 120% of the clock between the two runs.
     - medium
     - The assembled block is timed in one run at full size (make synth). The unit
       runs keep their budgets and bound only the paths inside each unit.
     - make synth (see the README for the commit it ran on)
   * - D21
     - The refresh hold for the oldest urgent ACT held every forced PRE and REFpb of other banks while the
       bank of that entry was still inside its own tRFCpb, so the forced REFpbs of a tick went out one
       tRFCpb apart. A bank could wait 308 clocks after a tick against the 196 that S charged, and a
       controller update started 963 clocks after it fell due at 48 banks.
     - high
     - The hold is gone, and a legal forced refresh request takes the row slot at once. The fallback starts
       when more than 8 banks are forced, and S charges a forced burst of up to 8 banks (the term T) or the
       fallback at every tick.
     - forced_burst of the rsd_sched unit bench, fallback of the rsd_ref unit bench, case_age_forced_chain,
       case_age_forced_chain_rfcab, case_update_ctrl_urgent (top level, both sizes)
   * - D22
     - The derivation of the PHY update ack bound had no term for a REFab issued just before the request,
       whose tRFCab the forced REFpbs must wait for, and it took refresh commands 4 clocks apart where the
       refresh unit issues them 5 apart.
     - medium
     - The per-PC bound has the term W for the rest of such a REFab's tRFCab and charges 10 clocks per
       forced REFpb. The worst case is 516 clocks at every size, within the fixed figures.
     - The PHY model checks the per-PC bound on every ack and, in the cases that ask for it, on the rise of
       ctrl_update_req. phymodel unit bench, case_update_after_fallback (top level)
   * - D23
     - An urgent ACT late in a read/write window was precharged by the other direction's urgent entry in the
       next window before its column. With tRCD above about 60 slots the two directions took turns opening
       and closing one bank and no column went out.
     - high
     - The window extends, for at most E = h(tRCD + 3 c) + 4 clocks, while a row opened by an urgent ACT of the
       mode still has a column of that entry to serve. S counts M + E for each window of the other direction.
     - rcd_livelock, rcd_sweep and late_act of the rsd_sched unit bench, case_age_window_long_trcd and
       case_age_window_served (top level, both sizes)
   * - D24
     - With every register at reset the age cap of 4,096 clocks was below S at depth 32, so the reset
       registers gave no age bound and set AGE_BOUND.
     - medium
     - The reset AGE_CAP is 10,240 clocks, above S at every supported size (6,991 at depth 32).
     - service test of the control unit bench, case_age_reset_bound (top level)
   * - D25
     - The mode rules did not say that the reads of a bank that refresh holds cannot issue, so a switch to
       write mode at a tick that forces every read bank looked like a breach of the rules.
     - low
     - The specification states it as part of "a column may issue". The case that showed it keeps its read
       banks below the forced level.
     - case_age_urgent_reset_cap (top level)
   * - D26
     - The read rank put read-merge-write reads ahead of every other read of equal urgency, and an RMW read was
       allocated, with an age of its own, whenever an entry came free. An urgent RMW read that hit the open row
       waited for an older write, which waited for an older read, which was held off the bank behind a read
       miss whose PRE the RMW read's hit refused. The PC issued nothing until forced refresh, and a write
       waited 20,148 counted clocks against a cap of 2,580. The same cycle formed through a read accepted a
       few clocks after a partial write, and through a partial chunk merged into an older whole entry.
     - high
     - Entries rank by urgency, then age. An RMW read is allocated before every read accepted after its write
       and counts its write's wait. No read enters while a write owes its RMW read, a partial chunk enters only
       while a read entry is free for its RMW read and never in the clock of a read, and a partial chunk never
       merges. Every rule that holds an entry back then points at an entry accepted earlier.
     - case_age_rmw_rank, case_age_rmw_rank_late, case_age_rmw_rank_merged, case_age_rmw_gap,
       case_age_rmw_merge_reads (top level, both sizes), case_age_rmw_gap_next, case_age_rmw_merge_writes,
       age_partial (top level), rmw_first, partial_stream, read_stream and random_reserve of the rsd_rq unit
       bench, urgent_rmw_order of the rsd_sched unit bench, the sched_pre proof
