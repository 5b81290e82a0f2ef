Registers
=========

The register block sits on the APB4 port. Every register is 32 bits wide at a word-aligned offset, and every
access completes without wait states once the block is out of reset. Reserved bits read as zero and ignore
writes. PREADY is low while the block is held in reset, and the specification's reset section gives the clock
in which it rises, so an access in the first clock after reset waits for it. An access to an unmapped offset,
a write to a read-only register, a write to a locked register, and a write that would leave
RMW_RESERVE at zero end with PSLVERR and change nothing.

Byte strobes apply to every writable register. A byte lane whose PSTRB bit is clear changes nothing: its bits
keep their value, a write-one-to-clear bit in it stays set, and a control bit in it takes no action. INIT_START,
SR_REQ, ROW_POLICY and COUNTER_CLEAR all sit in byte 0 of CTRL, so a CTRL write with PSTRB[0] clear starts
nothing, clears no counter and leaves the lock open. The same holds for the init table entries.

Timing, map and table registers are locked from the write that sets INIT_START. The C header
sw/rsd_hbmc_regs.h carries the same offsets and fields.

Control and status
------------------

======= ================ ====== ======== =================================================================
Offset  Register         Access Reset    Fields
======= ================ ====== ======== =================================================================
0x000   CTRL             RW     0x8      0 INIT_START (set only), 1 SR_REQ, 3:2 ROW_POLICY (0 closed,
                                         1 open, 2 adaptive, 3 closed), 4 COUNTER_CLEAR (write 1, reads 0)
0x004   STATUS           RO     0x0      0 READY, 1 INIT_BUSY, 2 IN_UPDATE, 3 PC0_IN_SR, 4 PC1_IN_SR,
                                         6:5 PC0_RATE, 8:7 PC1_RATE (0 1x, 1 2x, 2 4x)
0x008   ERROR            W1C    0x0      0 DECODE, 1 DEBT_LIMIT, 2 AGE_CAP, 3 UPDATE_LONG, 4 AGE_BOUND
                                         (sticky)
0x00C   ERROR_ENABLE     RW     0x1F     Same bits, irq is the OR of ERROR and ERROR_ENABLE
0x010   DECODE_ADDR      RO     0x0      Address of the last decode error
0x014   CONFIG           RO     build    7:0 NUM_BANKS, 15:8 QUEUE_DEPTH, 19:16 AXI_ID_W, 23:20 ROW_W
======= ================ ====== ======== =================================================================

ROW_POLICY decides which column commands carry auto-precharge. The last column of an entry is the one that
leaves it with no column still to issue.

- Closed (0, and 3 acts the same): the last column of an entry carries auto-precharge unless another queued
  entry hits the row, so a chunk needs one ACT unless refresh or an older urgent entry closes its row first.
- Open (1): no column carries auto-precharge. A row closes on a conflict, for refresh, or when it has been idle
  for IDLE_CLOSE clocks.
- Adaptive (2, the reset value): as closed, except that a bank taken for a sequential stream keeps its row
  open until the stream reaches the last chunk of the row.

IDLE_CLOSE applies under every policy.

IN_UPDATE is set from the first clock of an update's quiesce, which is the clock after the update starts
(clock r of the specification's PHY contract for a PHY request), to the clock in which phy_update_ack or
ctrl_update_req drops, both included. For a PHY request that rises in the clock in which phy_update_ack drops,
it is set from the second clock after the request rises.

A decode error sets DECODE and DECODE_ADDR before the first R beat of its read burst is presented, or at the
latest in the clock after the B of its write burst is first presented. Of a read and a write decode error
that arrive close together, either may be recorded last, so DECODE_ADDR can hold either address.

Timing
------

Twenty registers at 0x040 + 4 * n hold the timing set in 1.25 ns slots. They reset to the slot counts of the
timing set in the specification and are locked from INIT_START.

=== ====== ====================== ====== ==========
n   Offset Limit                  Reset  Range
=== ====== ====================== ====== ==========
0   0x040  tRCD                   12     0 to 511
1   0x044  tRP                    12     0 to 511
2   0x048  tRAS                   25     0 to 511
3   0x04C  tRC                    36     0 to 511
4   0x050  tRRDS                  2      0 to 511
5   0x054  tRRDL                  4      0 to 511
6   0x058  tFAW                   12     0 to 511
7   0x05C  tCCDL                  2      0 to 511
8   0x060  tRTP                   4      0 to 511
9   0x064  RD to WR               10     0 to 511
10  0x068  WR to RD, other group  7      0 to 511
11  0x06C  WR to RD, same group   11     0 to 511
12  0x070  WR to PRE              18     0 to 511
13  0x074  tRFCpb                 128    0 to 511
14  0x078  tRFCab                 280    0 to 511
15  0x07C  tRREFD                 7      0 to 511
16  0x080  tXS                    288    0 to 511
17  0x084  tCKESR                 12     0 to 511
18  0x088  tMRD                   12     0 to 511
19  0x08C  tREFI                  3120   0 to 8191
=== ====== ====================== ====== ==========

Every value in the range is legal, and rsd_bank enforces each limit on its own. A command waits until every
limit that applies to it has passed, whatever the other registers hold, so no setting lets a command out early.
Settings that break the usual relations between limits only make some limit the longer one:

- With tRC below tRAS plus tRP, two ACTs of one bank are at least tRAS plus tRP apart.
- With tFAW at or below four times tRRDS, the window never holds an ACT back.
- tRRDS, RD to WR and WR to RD of the other group apply between any two banks of the PC, so a same-group limit
  set below its other-group partner acts as the other-group value.
- A limit of 0 or 1 slot puts no wait between the two commands beyond the command rules, because no two
  commands that one limit relates can share a slot. The command rules include a precharge of at least six
  slots after a bank closes, so a tRP below six slots acts as six.

A limit longer than the field cannot be programmed. Bits above the field are dropped, so a write of 600 to a
nine-bit limit programs 88 slots, and software must not write such a value. The longest limits are 638.75 ns
and, for tREFI, 10.238 us.

tREFI sets the refresh tick. The tick interval is tREFI shifted right by one bit at the 1x rate, by two at 2x
and by three at 4x, in clocks, and an interval of zero ticks every clock. A tREFI that is too short for the
refresh commands to keep up breaks no timing. Refresh debt then climbs past +8, up to +15, and DEBT_LIMIT is
set in every clock in which a debt stays above +8, also after a write that clears it. Forced refresh then
yields for 1,024 clocks after each REFab or forced REFpb, as the specification's debt bound section
describes, so requests are still served, but without the age cap.

Address map
-----------

Five registers at 0x0A0 + 4 * n hold the hash masks MASK_PC, MASK_BG0, MASK_BG1, MASK_BA0 and MASK_BA1 (ROW_W
bits each). They reset to 0x0421, 0x0842, 0x1084, 0x2108 and 0x4210.

Policy
------

======= ================ ====== ========== ==============================================================
Offset  Register         Access Reset      Fields
======= ================ ====== ========== ==============================================================
0x0C0   TEMP             RW     0x2_5F55   7:0 2x threshold (85 C), 15:8 4x threshold (95 C),
                                           19:16 hysteresis (2 C)
0x0C4   SR_IDLE          RW     0x0        15:0 idle clocks before self-refresh, 0 disables
0x0C8   WATERMARK        RW     depth      5:0 high watermark (3/4 of QUEUE_DEPTH), 13:8 low (1/4)
0x0CC   AGE_CAP          RW     10240      13:0 age cap in clocks, urgency starts S clocks earlier
0x0D0   RMW_RESERVE      RW     2          5:0 read entries kept for RMW reads, 1 to QUEUE_DEPTH - 1
0x0D4   UPDATE_INTERVAL  RW     0x0        23:0 clocks between controller-initiated updates, 0 disables
0x0D8   IDLE_CLOSE       RW     64         8:0 clocks before an idle open row is closed
0x0DC   INIT_LEN         RW     12         5:0 number of table entries to run (locked)
======= ================ ====== ========== ==============================================================

The WATERMARK and RMW_RESERVE fields are six bits wide at every queue depth. A watermark above QUEUE_DEPTH acts
as QUEUE_DEPTH. An RMW_RESERVE of QUEUE_DEPTH or more acts as QUEUE_DEPTH - 1, so at least one read entry
always stays open to AXI reads. Both fields read back as written.

The update interval counts the clocks in which READY is set, and it pauses in exactly the clocks in which
IN_UPDATE is set. The count runs while UPDATE_INTERVAL is zero, and it restarts from zero at the end of each
controller-initiated update. A write to UPDATE_INTERVAL applies at once to the clocks already counted,
so a value at or below the count starts an update in the next clock. The write does not cancel an update that
has already started (IN_UPDATE set).

ERROR.UPDATE_LONG reports an update held longer than 1 us. It covers both kinds, a PHY-initiated update by the
time phy_update_ack is set and a controller-initiated one by the time ctrl_update_req waits for its ack. The
clock rule is the update hold rule of the PHY contract in the specification.

Age bound
---------

The block computes the service time S of the specification's age-cap section from the timing registers and
QUEUE_DEPTH, and an entry turns urgent when its wait reaches AGE_CAP minus S. S is ready at most 40 clocks
after the last timing write, and until then the threshold is zero, which makes every entry urgent. With the
default registers S is 6,991 clocks at depth 32 and 2,580 clocks at depth 8, so the default AGE_CAP of 10,240
gives a bound at every supported size and AGE_BOUND stays clear.

Some settings leave no bound. ERROR.AGE_BOUND is set in every clock from INIT_START on in which one of these
holds:

- AGE_CAP is below S, or no count of up to 32 ticks closes the sum that gives S (as when refresh cannot keep
  up at the 4x rate),
- UPDATE_INTERVAL is between 1 and S - 1,
- one chunk does not fit the reach of a read/write window, as the specification defines it.

A write that clears AGE_BOUND while such a setting stands is followed by the bit being set again. With AGE_CAP
below S, or with no tick count closing the sum, the threshold is half of AGE_CAP, and the AGE_CAP error still
reports every request that reaches the cap.

Initialization table
--------------------

Thirty-two registers at 0x100 + 4 * n hold the table entries, in the format given in the specification. Entries
0 to 11 reset to the default table and entries 12 to 31 to zero, and all are locked from INIT_START.

Activity counters
-----------------

Twelve read-only counters per pseudo-channel sit at 0x200 + 0x40 * PC + 4 * n. They reset to zero, count up
and wrap at 2^32, and CTRL.COUNTER_CLEAR clears all of them. Every command of a counted kind on the port
counts, those of the initialization table included. FORWARDS and MERGES count their events one clock later
than the other counters. The counts of the clock in which a COUNTER_CLEAR write completes are dropped.

=== =============== ======================================================
n   Counter         Counts
=== =============== ======================================================
0   READS           RD commands
1   WRITES          WR commands
2   ACT             ACT commands
3   PRE             PRE and PREA commands
4   REFPB           REFpb commands
5   REFAB           REFab commands
6   ROW_HITS        Column commands to a row that served one since its ACT
7   FORWARDS        Columns forwarded from a write entry to a read entry
8   MERGES          Write chunks merged into an existing entry
9   RMWS            Read-merge-write reads started
10  TURNAROUNDS     Changes between read and write mode
11  BUSY_SLOTS      Column slots used
=== =============== ======================================================
