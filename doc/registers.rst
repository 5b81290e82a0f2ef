Registers
=========

The register block sits on the APB4 port. Every register is 32 bits wide at a word-aligned offset, and every
access completes without wait states once the block is out of reset. Byte strobes apply to every writable register. Reserved bits read as
zero. PREADY is low while the block is held in reset, which lasts two clocks after rst_n is released
because the release passes a synchronizer, so an access in the first clock after reset waits for it. An access to an unmapped offset, a write to a read-only register, a write to a locked register, and a
write of zero to RMW_RESERVE end with PSLVERR and change nothing.

Timing, map and table registers are locked from the write that sets INIT_START. The C header
sw/rsd_hbmc_regs.h carries the same offsets and fields.

Control and status
------------------

======= ================ ====== ======== =================================================================
Offset  Register         Access Reset    Fields
======= ================ ====== ======== =================================================================
0x000   CTRL             RW     0x8      0 INIT_START (set only), 1 SR_REQ, 3:2 ROW_POLICY (0 closed,
                                         1 open, 2 adaptive), 4 COUNTER_CLEAR (write 1, reads 0)
0x004   STATUS           RO     0x0      0 READY, 1 INIT_BUSY, 2 IN_UPDATE, 3 PC0_IN_SR, 4 PC1_IN_SR,
                                         6:5 PC0_RATE, 8:7 PC1_RATE (0 1x, 1 2x, 2 4x)
0x008   ERROR            W1C    0x0      0 DECODE, 1 DEBT_LIMIT, 2 AGE_CAP, 3 UPDATE_LONG (sticky)
0x00C   ERROR_ENABLE     RW     0xF      Same bits, irq is the OR of ERROR and ERROR_ENABLE
0x010   DECODE_ADDR      RO     0x0      Address of the last decode error
0x014   CONFIG           RO     build    7:0 NUM_BANKS, 15:8 QUEUE_DEPTH, 19:16 AXI_ID_W, 23:20 ROW_W
======= ================ ====== ======== =================================================================

Timing
------

Twenty registers at 0x040 + 4 * n hold the timing set in 1.25 ns slots, in this order: tRCD, tRP, tRAS, tRC,
tRRDS, tRRDL, tFAW, tCCDL, tRTP, RD to WR, WR to RD other group, WR to RD same group, WR to PRE, tRFCpb,
tRFCab, tRREFD, tXS, tCKESR, tMRD and tREFI. They reset to the slot counts of the timing set in the
specification. tREFI is 13 bits wide and the others 9 bits.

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
0x0CC   AGE_CAP          RW     4096       13:0 age cap in clocks; urgency starts 3,000 clocks earlier
0x0D0   RMW_RESERVE      RW     2          5:0 read entries kept for read-merge-write, at least 1
0x0D4   UPDATE_INTERVAL  RW     0x0        23:0 clocks between controller-initiated updates, 0 disables
0x0D8   IDLE_CLOSE       RW     64         8:0 clocks before an idle open row is closed
0x0DC   INIT_LEN         RW     12         5:0 number of table entries to run (locked)
======= ================ ====== ========== ==============================================================

The WATERMARK and RMW_RESERVE fields are six bits wide at every queue depth, and a value above QUEUE_DEPTH
acts as QUEUE_DEPTH.

Initialization table
--------------------

Thirty-two registers at 0x100 + 4 * n hold the table entries, in the format given in the specification. They
reset to the default table and are locked from INIT_START.

Activity counters
-----------------

Twelve read-only counters per pseudo-channel sit at 0x200 + 0x40 * PC + 4 * n. They count up and wrap at 2^32,
and CTRL.COUNTER_CLEAR clears all of them.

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
