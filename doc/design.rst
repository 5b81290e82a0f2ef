Design notes
============

These notes describe the inside of Resende-HBMC for the designers who work on it. What is visible at the
ports is in interface.rst and registers.rst.

Units
-----

=========== ========= ===========================================================================
Unit        Instances Job
=========== ========= ===========================================================================
rsd_axi     1         AXI4 slave, address map, burst split, write packing, B order, per-ID reorder,
                      R drain
rsd_rq      1 per PC  Read and write entries, row-hit CAM, age matrices, hazards, forwarding,
                      merging, read return tags, control of the data buffers
rsd_bank    1 per PC  Open rows and timers in slot units, legality flags for the next clock
rsd_sched   1 per PC  Three-stage scheduler and the PHY command registers
rsd_ref     1 per PC  Refresh debt, temperature rate, all-bank fallback, self-refresh
rsd_rmw     1 per PC  Read-merge-write control
rsd_init    1         Initialization table, PHY updates, channel stop
rsd_csr     1         APB registers, errors, activity counters
rsd_pc      1 per PC  Wrapper of the per-PC units. It holds the data buffers of rsd_rq beside it
                      (rsd_rq_buf, with the write data to the PHY), and the refresh and update
                      holds between rsd_rq and rsd_sched (rsd_pc_hold)
=========== ========= ===========================================================================

Signal prefixes name the driving unit: axi\_, rq\_, sc\_, bk\_, ref\_, rmw\_, init\_, csr\_ and cfg\_ (a
register). Ports of every module are declared in the body, after the localparam includes, because Verilog-2005
does not allow a localparam in a port width of an ANSI header.

Clock and slots
---------------

One clock of 2.5 ns holds two 1.25 ns slots. The row command sits at slot 0, column slot 0 at slot 0 and
column slot 1 at slot 1. Bank timers count slots, so a column in slot 1 and a column in slot 0 of the next
clock are one slot apart, and a bank group with tCCDL of two slots takes one column every clock in one slot.

Command path
------------

The sc\_ outputs of rsd_sched are registers and are exactly the commands on the PHY port in that clock.
rsd_bank and rsd_rq take them in the same clock.

- rsd_bank updates its timers from the port commands. Its bk_*_ok flags say whether a command issued in the
  next clock breaks a timing, counting every command on the port up to and including this clock. The flags
  never see the commands of the clock they are used for, so stage 3 of the scheduler applies the same-clock
  rules itself. The two column slots keep to one direction, different bank groups and different column
  positions. ACT, REFpb, REFab, MRS, SRE and SRX need their banks closed and a column needs its bank open, so
  the flags of one clock never allow both. A PRE or PREA that meets a column of its clock is cancelled and
  waits. A forced one never meets a column, because the forced hold keeps the columns off its banks.
- The flags are a few gates deep behind the port registers. The load value and hold bits of every timer class
  depend on the timing registers alone, which are locked from INIT_START, so rsd_bank keeps them in one
  register that resets to the longest count. The bank and group of each port command are decoded once. The
  PREA, REFab, MRS and SRE flags reduce the registered state of every bank and are cleared by the command
  types of the clock, with no bank decode in front of the reduction. That is exact because a bank that a
  command closes is held by the six-slot reopen floor, and a bank that is still refreshing takes no command.
- rsd_rq clears the pending bit of a granted column in the clock it is on the port, and stage 1 of the
  scheduler registers it one clock later. A candidate can therefore be two clocks stale, and stage 3 skips any
  candidate that matches the grants of the two previous clocks.
- A row-hit bit can be three clocks stale. rsd_bank keeps a closed bank precharging for at least six slots,
  whatever tRP holds, so a bank cannot close and reopen in that time, and a bank that rsd_bank reports open
  for a column command holds the row that the hit bit saw.

Stage 3
-------

Stage 3 has the least time of the three stages, because the bank flags and the refresh request reach it late
in the clock. The column choice therefore does not wait for the row slot. The row slot is chosen beside it,
and a PRE or PREA that meets a granted column is cancelled at the end.

- Slot 0 takes, in each bank group, the first candidate that passes the recheck, else the second. Urgent
  groups go first, then the group that slot 0 served last clock, then round robin. While an urgent candidate
  waits, the bank group of the oldest one, which stage 2 registers, takes the place of the group served last
  clock in both slots, so urgent entries of different groups are served by age.
- Slot 1 is chosen five times in parallel, once for each outcome of slot 0 (one of the four bank groups, or
  none), and the outcome of slot 0 selects one result. Each copy leaves out the bank group and the column
  position that slot 0 would take.
- The auto-precharge hint and the stream flags are worked out per candidate before the choice and selected
  with the grant. The bank arrays of the stream flags are written one clock after the grant, and a compare
  with the banks on the port stands in for that clock.

Row close
---------

Under the closed policy the column that leaves its entry with no column to issue carries auto-precharge,
unless another queued entry hits the row. Stage 1 passes each entry's pending columns to stage 3, which drops
the columns granted in the last three clocks, so a column held back by a hazard or an RMW fill still keeps
the row open.

The adaptive policy adds a stream hint. A row that has served two entries at once is taken for a sequential
stream and stays open until its last chunk. A bank whose last row was streamed to its last chunk keeps its
next row open from the first chunk as well, because a stream often finds one chunk of a row alone in the
queue. A PRE to the bank drops that hint, so random traffic soon returns to auto-precharge.

Row commands
------------

Stage 1 marks an entry as a row candidate when it needs an ACT or a PRE. For an ACT it only asks that the
entry's own bank is closed and past its own timers (bk_idle from rsd_bank). The channel limits (tRRDS,
tRRDL, tFAW and tRREFD) are left to the recheck in stage 3. They open and close from one clock to the next,
and a filter in stage 1 would keep every ACT candidate two clocks behind the end of each window.

Stage 2 offers one row candidate per bank group, the oldest entry of that group that needs a row command
(urgent entries sort first in the age matrix). It is taken from the current mode unless only the other
direction has one in that group, or the other one alone is urgent. Stage 3 takes the first legal candidate,
an urgent one first, and the order of the four groups rotates every clock. While an urgent entry needs a row
command, stage 2 starts the order at the bank group of the oldest one instead, so it is not held back by the
rotation behind younger urgent entries of other groups. An ACT issued in the last two
clocks still shows as a stale candidate and tRRDL holds its group, so candidates from the other groups keep
the row slot busy. This also spreads the rows opened ahead of the columns over the bank groups, which the
two column slots need.

A PRE candidate is picked from a queue state two clocks old. If its bank took an ACT in the clock of that
state, the hit bits of the new row are not in it yet, and the PRE could close the row before its first column.
Stage 2 therefore carries the entry and direction of each row candidate, and stage 3 lets a PRE out only while
the stage-1 registers, one clock newer, still ask for a PRE from that entry to that bank. Any later ACT needs
the bank closed in one of the two states, so neither would ask for the PRE. This holds whatever tRAS is set to.

A row that only the other direction still hits does not hold off a miss of the current mode. In read mode a
read may close a row that only queued writes hit, and in write mode a write may close a row that only reads
hit. The other direction opens no row in a bank where entries of the current mode wait, so the two
directions cannot take turns reopening one bank. Without this, a read to a bank whose open row was kept for
queued writes waited for the next write drain, and every later read of its AXI ID waited behind it.

Urgent entries rank among themselves in stage 1. For each entry it forms, from the priority matrix and a bank
compare, whether an urgent entry ranked ahead of it hits or misses the open row of its bank. An urgent miss
may precharge unless an earlier urgent hit of its direction still has columns to issue, and the urgent
entries ranked behind it keep their columns off the bank meanwhile.

The row slot registers the entry and direction of an urgent ACT with the command. The mode logic keeps one bit
per entry and direction for a row opened that way in the current mode. The bit is set from the row slot
register, waits for the hit bit that the queue shows a clock after the ACT, and clears once that hit has
dropped, once the entry has no column left, and at every switch. While a set bit has a column that may issue,
the switch at the end of the dwell waits. A counter of the clocks that the extension has held the mode
restarts at each switch and ends the extension at E, which a register computes from tRCD and tCCDL. A tRCD
longer than the rest of a window would otherwise let the other direction close the row before its column in
every window. An urgent ACT picked in the last clock of a mode would reach the port in the first clock of the
next one and get no bit, so stage 3 drops an urgent ACT whose direction is not the mode of the next clock
while the other direction has urgent entries. That next mode follows from the dwell, the extension and the
two urgency flags, all registered, so the row pick does not wait for the watermark compare.

Queues
------

Read entries hold AXI read chunks and read-merge-write reads. The top RMW_RESERVE entries take RMW reads only,
but entry 0 is never reserved, so the reserve is at most QUEUE_DEPTH - 1 and AXI reads always keep one entry.
At most QUEUE_DEPTH minus that reserve hold AXI reads, so a read queue full of reads that wait on partial
writes still has entries for the RMW reads that release them. rsd_rmw grants those entries to the oldest unfilled partial write first, because a younger
write's RMW read would wait behind the older write, which would then find no entry.

The scheduler ranks reads by the age matrix of the read queue, so an RMW read must be allocated before every
read accepted after its write. rsd_rq_alloc keeps AXI reads out while any write entry owes an RMW read (an
unfilled partial column and no RMW read yet, settled or not), and never takes a read and a partial chunk in
one clock. A partial chunk goes in only while an adder tree over the entries, plus one per free read entry and
minus one per owing write, is above zero, so an owed RMW read always finds an entry and is taken about four
clocks after its write. A read that has waited with an entry picked holds partial chunks off until it is
taken. A flag of one clock is not enough, because read entries that free one at a time could each go to the
RMW read of a new partial chunk while the read kept waiting. The RMW read copies its write's age after the same clock edge. A partial chunk never merges, because an
entry made partial by a merge would wait for an RMW read ranked behind reads accepted after the entry.

A write chunk merges only into an entry with no unfilled partial column, and an RMW read is only taken for an
entry that has one, so the two never meet on one entry. The merge decision, which also selects the write
buffer address, therefore does not wait for the RMW handshake, which settles late in the clock. For the same
reason the free-entry picks of the next clock are formed for every outcome of this clock's takes, and the
takes only select one.

Write data leaves the write buffer two clocks after its WR is on the port. Read data is written into the read
buffer at the entry and column position of the tag that rsd_rq pushed when the RD went out.

Refresh
-------

rsd_ref requests refresh commands from the scheduler, which merges them into the row slot at stage 3 and acks
in the clock the command is on the port. A bank at the forced debt level is held: rsd_pc_hold hides that bank's
queue entries from the scheduler, so no row opens for them until the refresh has gone out. In the all-bank
fallback and during self-refresh entry every bank is held.

The REFpb pick takes three stages, because a 48-way maximum of 5-bit keys does not fit in one 2.5 ns clock.
The first stage registers each bank's key, whether the bank is a candidate, and one bit per key that holds a
candidate. The key is the debt as a level from 0 to 16, lifted by five for a forced bank and for an owed bank
with no pending column, so 22 keys rank the three classes of the specification. The second stage finds the
highest key with a candidate and registers the candidates at it, and the third finds the lowest of them. Each
search is a binary tree. The busy vector comes from the queue outputs through one register in rsd_ref, which is
the same vector the pull-in and self-refresh logic use.

A debt saturates at +15. While any debt is out of range, the next forced REFpb or REFab starts a 1,024-clock
yield counter, and during the yield the forced flags and holds read as clear and refresh issues no PRE and no
fallback, so queued requests still reach the port when refresh cannot keep up with tREFI.

rsd_axi flags any read or write that is between its handshake and its response. The SRE request is masked in
every clock that sees that flag, a pending column of the PC or an owed bank, so no request handshaked two
clocks before an SRE is still open at it.

Initialization and updates
--------------------------

rsd_csr_age derives the service time S for the urgency threshold. Five register stages turn the timing
registers into the terms of the specification with adds, maxima and one constant multiply by QUEUE_DEPTH. A
search then tries one tick count per clock, adding F to the trial and I to the limit, and keeps the first
trial below its limit, so no divider is needed. The first stage takes the larger of each same-group and
other-group pair and puts a floor of two slots under tCCDL, and the second stage takes the remaining maxima
together with the rounding to clocks, so the pairs add no stage. A timing write restarts the pipeline and the
search, and the threshold is zero until the search ends. Where the cap gives no bound the threshold is half
the cap. The timing registers change only before INIT_START,
so the search never runs under traffic.

rsd_init holds every pseudo-channel stopped until the table has run, then sets READY. Refresh requests pass the
stop, except while the PHY owns the channel during an update, when nothing is issued.
From the clock a PHY request is seen, and through a controller quiesce, the init_ref_forced flop lets only
refresh at the forced level out of rsd_ref, so nothing but forced refresh stands between a request and its
ack. A PHY update is acknowledged only once no bank is forced. A controller update starts only in a clock with no
bank forced, and its quiesce then waits for the drain alone, so a tick during it cannot stretch it. A PHY
request that arrives during a controller update waits for all of it. One hold counter serves both updates
and sets the update error past 1 us, whether phy_update_ack or ctrl_update_req is held.
The stop, the refresh enable and the command of the current table entry are flops in rsd_init, loaded from
the next sequencer and update states, so they change in the same clock as those states and reach the
scheduler and rsd_ref straight from a flop.

rsd_csr decodes PADDR in the APB setup phase. The read data of every register that only an APB write
changes, PSLVERR and the selects of STATUS, ERROR, DECODE_ADDR and the counters are registered there. The
init table is read in rsd_init, which loads the entry at the setup-phase address into its own read flop, so
for a table access rsd_csr registers only the select. In the access phase PRDATA is the registered value,
the table read flop or the selected live register as it stands in that clock, and a write merges its
strobed bytes into that value. No path runs from PADDR to PRDATA or to the table write data within one
clock, and the port keeps its zero wait states.
