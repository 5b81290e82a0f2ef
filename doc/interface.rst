Resende-HBMC interface specification
====================================

Resende-HBMC controls one HBM3 channel as two independent 32-bit pseudo-channels (PC0 and PC1) at 6.4 Gb/s
per pin. It takes AXI4 requests on a 1,024-bit slave port, keeps its registers on an APB4 port, and drives a
command-level PHY interface with one row-command slot and two column-command slots per pseudo-channel and
clock. Everything runs on one clock of 400 MHz (2.5 ns), which is four HBM3 CK cycles and one sixteenth of the
pin rate.

A 32-byte column (one BL8 burst) is the unit of DRAM access. Four neighbouring columns form a 128-byte chunk,
which is the unit of queueing. One AXI beat of 128 bytes per clock equals the peak of both pseudo-channels
together (51.2 GB/s).

This document specifies what is seen at the ports and registers. It is written so that the block can be
verified from it alone.

Parameters
----------

============= ================================================ ========
Parameter     Range                                            Default
============= ================================================ ========
NUM_BANKS     16, 32 or 48 banks per PC (one to three SIDs)    48
QUEUE_DEPTH   8 to 32 read and 8 to 32 write entries per PC    32
AXI_ID_W      1 to 8                                           8
ROW_W         14 or 15                                         15
============= ================================================ ========

The address width is 32 bits. Formal runs also elaborate the units with 4 banks and 4-entry queues.

Ports
-----

Clock, reset and sensor
~~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ===== ==============================================================================
Port            Dir   Width Meaning
=============== ===== ===== ==============================================================================
clk             in    1     The only clock, 400 MHz
rst_n           in    1     Active-low reset, asserted asynchronously, released through a synchronizer
temperature     in    8     Device temperature in degrees C, synchronous to clk
irq             out   1     OR of the enabled sticky error bits
=============== ===== ===== ==============================================================================

AXI4 slave
~~~~~~~~~~

The AXI4 port has the usual five channels with the signal names ``s_axi_<channel><signal>``. Data is 1,024 bits
with 128 byte strobes. IDs are AXI_ID_W bits.

======================= ===== ========= =====================================================================
Port                    Dir   Width     Notes
======================= ===== ========= =====================================================================
s_axi_awid / arid       in    AXI_ID_W
s_axi_awaddr / araddr   in    32        Byte address
s_axi_awlen / arlen     in    8         Beats minus one
s_axi_awsize / arsize   in    3         1 to 128 bytes per beat
s_axi_awburst / arburst in    2         FIXED, INCR, WRAP
s_axi_awlock / arlock   in    1         Exclusive accesses are answered OKAY (not supported)
s_axi_*cache, prot,     in    4, 3,     Ignored
qos, region                   4, 4
s_axi_wdata             in    1024
s_axi_wstrb             in    128
s_axi_wlast             in    1
s_axi_bid, bresp        out   ID, 2     OKAY or DECERR
s_axi_rid, rresp, rlast out   ID, 2, 1  OKAY or DECERR
s_axi_rdata             out   1024
======================= ===== ========= =====================================================================

The master must not cross a 4 KB boundary in one burst, must not interleave write data, and must send W beats
in AW order, as AXI4 requires.

APB4 slave
~~~~~~~~~~

=============== ===== ===== ======================================================
Port            Dir   Width Notes
=============== ===== ===== ======================================================
s_apb_psel      in    1
s_apb_penable   in    1
s_apb_pwrite    in    1
s_apb_paddr     in    12    Byte address of a 32-bit register
s_apb_pwdata    in    32
s_apb_pstrb     in    4
s_apb_pprot     in    3     Ignored
s_apb_prdata    out   32
s_apb_pready    out   1     Low while the block is in reset, then set for every access
s_apb_pslverr   out   1     Unmapped offset, or a write to a locked register
=============== ===== ===== ======================================================

PHY command interface
~~~~~~~~~~~~~~~~~~~~~

Each signal is a vector over the pseudo-channels (index PC) or over the column ports (index PC*2+slot). A row
command sits at slot 0 of its clock. Column slot 0 sits at CK phase 0 and slot 1 at CK phase 2, so the two
slots of a clock are 1.25 ns apart.

=================== ===== ================== ===============================================================
Port                Dir   Width per index    Meaning
=================== ===== ================== ===============================================================
phy_row_valid       out   1 per PC           A row command this clock
phy_row_cmd         out   3                  ACT 0, PRE 1, PREA 2, REFpb 3, REFab 4, MRS 5, SRE 6, SRX 7
phy_row_sid         out   2                  Stack ID
phy_row_bg          out   2                  Bank group
phy_row_ba          out   2                  Bank
phy_row_row         out   ROW_W              Row (ACT)
phy_row_mr          out   4                  Mode-register number (MRS)
phy_row_value       out   8                  Mode-register value (MRS)
phy_col_valid       out   1 per port         A column command in this slot
phy_col_write       out   1                  WR when set, RD when clear
phy_col_ap          out   1                  Auto-precharge
phy_col_sid         out   2
phy_col_bg          out   2
phy_col_ba          out   2
phy_col_col         out   5                  Column of 32 bytes in the 1 KB row
phy_wdata_valid     out   1 per port         Write data for a WR of this slot
phy_wdata           out   256 per port
phy_rdata_valid     in    1 per port         Read data for a RD of this slot
phy_rdata           in    256 per port
phy_init_complete   in    1                  PHY training done, level
phy_update_req      in    1                  PHY-initiated update request
phy_update_ack      out   1
ctrl_update_req     out   1                  Controller-initiated update request
ctrl_update_ack     in    1
=================== ===== ================== ===============================================================

Field values outside the command that uses them are don't-care. The 32 bytes of a column map to data bits by
byte address, byte 0 in bits 7:0.

PHY contract
------------

- Write data for a WR on slot s of clock c is driven on phy_wdata of the same port index, with phy_wdata_valid
  set, in clock c + 2 exactly. phy_wdata_valid is never set otherwise.
- Read data for the RD commands of one clock returns in one later clock, on the port indices of their slots, a
  constant latency L after the command. L is chosen by the PHY between 4 and 24 clocks and may change only while
  an update is acknowledged. Read data arrives only for issued reads, in command order.
- The PHY raises phy_init_complete once after reset and keeps it set. No command is issued before it is set.
- At a reset of the block the PHY drops the read data it owes and ends any update.
- PHY-initiated update. The PHY raises phy_update_req and holds it. The controller stops issuing new commands,
  lets every forced refresh go out until no bank is at the forced level, waits until no read data and no
  write data is owed, and then raises phy_update_ack. No ACT, RD, WR or MRS goes out from the second clock
  after phy_update_req rises, and from then on a PRE goes out only for refresh. A request that rises in the
  clock in which phy_update_ack drops stops them from the third clock after it rises. The ack comes within the
  bound given below. While phy_update_ack is set no command is issued. The PHY drops phy_update_req when
  the update is done, and the controller drops phy_update_ack in the next clock and resumes. The PHY may hold
  one update for at most 1 us.
- Controller-initiated update. The update falls due when the interval count of doc/registers.rst reaches
  UPDATE_INTERVAL. It starts in the first clock from the due clock on in which no bank of either PC was at
  the forced level in the clock before, because the forced flags are registered from the debts. The
  controller then stops issuing new commands, waits until no read data and no write data is owed, raises
  ctrl_update_req, and waits for ctrl_update_ack. As for a PHY request, no ACT, RD, WR or MRS goes out from
  the second clock after the start. The controller issues nothing while the request is set and drops the
  request in the clock after it sees the ack. The PHY raises ctrl_update_ack within 1 us of the rise of
  ctrl_update_req. ctrl_update_req rises within the acknowledge bound below, counted from the due clock in
  place of clock r.
- Refresh during an update. From clock r + 1 for a PHY request that rises in clock r, and from the clock
  after a controller-initiated update starts, until the update ends, the refresh unit requests only
  refresh at the forced level: forced PRE and REFpb, and the PREA and REFab of the all-bank fallback.
  Unforced REFpbs, pull-ins and the payment of a self-refresh entry wait. The scheduler can still have
  taken one unforced REFpb in the clock before, so the last one goes out in clock r + 1 at the latest.
- Update hold. Both updates are held by the PHY, a PHY-initiated one while phy_update_ack is set and a
  controller-initiated one while ctrl_update_req is set. A hold of more than 400 clocks (1 us) sets the
  sticky update error bit (ERROR.UPDATE_LONG) within 3 clocks of its 401st clock. An ack seen in one of the
  first 400 clocks of ctrl_update_req, or a PHY request that drops in one of the first 400 clocks of
  phy_update_ack, never sets it.
- A PHY request and a controller update meet in one of these ways:

  - A PHY request seen in the clock in which a due controller update would start goes first.
  - A PHY request that rises after a controller update has started, in its quiesce or while
    ctrl_update_req is set, waits for the whole controller update. It is then handled as one that rises in
    the clock after ctrl_update_req drops, so commands can go out in that clock and the next, and its ack
    bound counts from that clock in place of clock r. The quiesce is not handed to the PHY update, because
    its clocks count in the age wait, and a PHY that raised its requests inside repeated quiesces could
    then add them without limit.
  - A controller update that falls due during a PHY update, from the clock phy_update_req rises to the
    clock phy_update_ack drops, waits for it. Its ctrl_update_req rise bound counts from the clock after
    phy_update_ack drops, in place of the due clock.
- Unlike a PHY-initiated update, a controller-initiated one does not wait for a bank that a tick forces
  after it has started. That bank is refreshed once the update ends, like a bank that a tick forces while
  ctrl_update_req is set. The quiesce therefore takes at most 96 clocks from its start to ctrl_update_req
  whatever refresh does, and this is the figure that the service time of the age cap counts for it. Waiting
  for those banks would add up to the 420 clocks of the refresh terms below to each quiesce that the
  service time counts.

Update acknowledge bound
~~~~~~~~~~~~~~~~~~~~~~~~

The ack bound is a fixed figure for each supported size. It holds for every PHY request, whatever the
traffic and the temperature, with the default timing set and with any timing registers in which tRAS, tRP,
WR to PRE, tRFCpb, tRFCab and tRREFD are no longer and tREFI is no shorter than in the default set:

====== ===========
Banks  Ack bound
====== ===========
16     516 clocks
32     608 clocks
48     800 clocks
====== ===========

For a PHY update request that rises in clock r, the ack comes no later than clock r + 516 at 16 banks,
clock r + 608 at 32 banks and clock r + 800 at 48 banks. Where the request waits for a controller update,
clock r is the clock after ctrl_update_req drops, and for the rise of ctrl_update_req clock r is the due
clock (see the PHY contract).

We derive the figures from a per-PC bound of r + 96 + X, where X is the larger over the two PCs of
140 A + 10 B + 64 (K - 1) + W, counted from clock r up to the ack:

- A is the number of REFab the PC issues,
- B is the number of forced REFpb it issues,
- K is the largest number of those REFpb that go to one bank (one when B is zero),
- W is the number of clocks after clock r in which the tRFCab of a REFab issued before clock r still runs
  (zero when there is none).

With no refresh before the ack the bound is 96 clocks. The refresh terms come from these steps.

- Only forced refresh goes out before the ack (see the PHY contract), apart from the one unforced REFpb that
  a request can meet in clock r + 1. That REFpb lowers a bank below the forced level, so it adds no forced
  REFpb, and its tRFCpb is over before two ticks, at least 390 clocks apart, could force that bank.
- For a PHY update, refresh runs alongside the drain of reads and writes, and the ack follows the later of
  the two. It comes 7 clocks after the last forced REFpb, because the debt passes two registers before
  rsd_init sees that no bank is forced, and rsd_init then waits its drain clocks.
- For a controller update, refresh and drain can run in series. A bank forced at the due clock is refreshed
  while traffic still runs, the update starts 2 clocks after its last forced REFpb, and the quiesce then
  drains. The refresh terms below are the same. The once-per-update waits (34 clocks) then add to the
  drain instead of running alongside it. The drain alone takes the stop and pick pipeline, the read
  latency of at most 24 clocks and the 4 drain clocks of rsd_init, which is well under the 62 clocks that
  leave room for the 34 in the 96.
- An acknowledged refresh request is masked while the moved debt passes the three pick stages, and the
  scheduler takes the next one in the clock before it reaches the port. The next refresh command of a PC
  therefore reaches the port 5 clocks after the last one when its bank is ready. A REFpb that waits for
  tRREFD after the REFpb before it comes 3 clocks after tRREFD ends, 7 clocks after that REFpb in the default
  set.
- A forced bank that is open needs a PRE before its REFpb, so a REFpb costs at most two commands, 10 clocks.
  After a REFab every bank is closed, so each forced REFpb then costs one command. Only the one ACT that can
  still go out in clock r + 1 opens a bank again, which adds one PRE. Refresh never precharges an unforced
  bank.
- Four waits come once per update. The unforced REFpb of clock r + 1 takes 5 clocks. The first PRE can wait
  13 clocks, for tRAS after an ACT issued just before its bank turned forced or for tWR after a WR still in
  the scheduler pipeline at the stop. The last REFpb comes at most 9 clocks after its PRE (tRP and the
  pick), and the ack follows 7 clocks later. These 34 clocks fit in the 96, which the drain path needs for
  the read latency limit of 24 clocks and the stop and drain pipeline.
- A bank that needs more than one REFpb waits tRFCpb (64 clocks) between them. With many forced banks the
  requests of the other banks fill that time, but with one or two forced banks the pipeline idles, so each
  REFpb past the first of the most refreshed bank adds 64 clocks.
- Each REFab can wait tRFCab (140 clocks) for the REFab before it, and the first one for the last REFab of
  the initialization table or for the tRFCpb of the unforced REFpb. A REFab issued before clock r holds
  every later command of the PC until its tRFCab ends, which W counts. W is below 140 clocks.

At most 8 banks of a PC pay by REFpb before the ack, because with more than 8 banks forced the all-bank
fallback takes over and pays by REFab. Back-to-back updates at the 4x rate can leave a bank two ticks above the
forced level, which needs three REFpbs or three REFabs. A REFab before clock r pays one of them, so with W
above zero A and K are at most 2, and X stays below the 420 clocks of three REFabs. The worst cases in the
default set are these, and each is within the ack bound of its size:

====== ============================== ======================== ===========
Banks  Paid by REFpb (8 banks, K 3)   Paid by REFab (A 3)      Ack bound
====== ============================== ======================== ===========
16     464 clocks (B 24)              516 clocks               516 clocks
32     464 clocks (B 24)              516 clocks               608 clocks
48     464 clocks (B 24)              516 clocks               800 clocks
====== ============================== ======================== ===========

While refresh cannot keep up with the ticks (a debt outside -8 to +8, see Debt bound), the first forced
REFpb or REFab before the ack starts a yield in which no bank is forced, so the ack waits for at most one
forced REFpb with its PRE, or one PREA and REFab, and comes within the same figures.

Command rules
~~~~~~~~~~~~~

Every command obeys the timing set below, measured in real time between the slots of the commands involved.
Besides the timings:

- A clock has at most one row command and at most two column commands.
- The two column commands of one clock go in the same direction, to different bank groups, and to different
  column positions (column bits 1:0).
- No column command goes to the bank of the same clock's ACT, PRE or REFpb, and none shares a clock with PREA,
  REFab, MRS, SRE or SRX.
- RD and WR go to an open bank (the row is the one opened by its last ACT). ACT and REFpb go to a closed bank.
  REFab, MRS and SRE need every bank closed. In self-refresh only SRX may be issued.
- The bank group of tCCDL, tRRDL and tWTRL is the bank-group field alone, across stack IDs.
- PREA waits until every open bank may be precharged and no auto-precharge or REFpb is still running.
- REFpb needs its bank closed with tRC and tRP met and tRFCpb passed since that bank's last REFpb. tRREFD runs
  from a REFpb to the next ACT or REFpb of any other bank.
- REFab, MRS and SRE wait tRC after the last ACT of every bank, as REFpb does for its own bank. This is later
  than tRAS plus tRP only where tRC is set above that sum.
- tCCDS is one slot, so two column commands of one clock in different bank groups never break it.
- REFpb is not counted in the tFAW window. A PRE to a closed bank is a no-op for the device.
- After a reset the DRAM can hold a bank open that the controller takes as closed, so a PREA starts tRP on
  every bank that has seen no ACT, PRE, PREA or REFpb since the reset, as it does on an open bank.
- Every limit is enforced on its own, whatever values the other timing registers hold. No relation between
  two limits is assumed, so no setting of the registers lets a command out early.
- The next ACT of a bank waits tRC after its last ACT, tRP after the PRE or PREA that closed it, tRFCpb after
  its last REFpb, and tRP after the start of its auto-precharge. An auto-precharge never starts before ACT +
  tRAS, so two ACTs of one bank are at least tRAS plus tRP apart even when tRC is set lower.
- A bank closed by PRE, PREA or a column with auto-precharge counts as precharging for at least six slots
  (7.5 ns) from that command, whatever tRP holds, so no ACT, REFpb, REFab, MRS or SRE that needs it
  precharged comes sooner. The scheduler's row-hit information can be three clocks old, and it must never
  see another row of an open bank.
- The controller holds the next ACT after an auto-precharge with sums of slot counts: tRAS plus tRP after the
  ACT, tRTP plus tRP after each RD and WR to PRE plus tRP after each WR of the row. A sum of two rounded counts
  can be one slot longer than the picosecond sum. In the default set WR to PRE plus tRP is 30 slots for
  36.25 ns, and tRAS plus tRP is 37 slots for 45 ns, so two ACTs of one bank are at least 19 clocks apart.

Timing set
~~~~~~~~~~

The controller counts time in slots of 1.25 ns and rounds every limit up to whole slots, except tREFI, which it
rounds down. A verifier checks real time against the picosecond values. The values and the reason for each are
kept in the timing include file (rtl/include/rsd_timing.vh). The timing registers reset to these values.

========================== =========== ======= ======================================================
Limit                      ps          Slots   Between
========================== =========== ======= ======================================================
tRCD                       14,000      12      ACT and RD or WR of that bank
tRP                        14,000      12      PRE (or auto-precharge start) and ACT of that bank
tRAS                       31,000      25      ACT and PRE of that bank
tRC                        45,000      36      ACT and ACT of that bank
tRRDS                      2,000       2       ACT and ACT, different bank groups
tRRDL                      4,000       4       ACT and ACT, same bank group
tFAW                       15,000      12      First and fifth ACT of a PC
tCCDS                      1,250       1       Column and column, different bank groups
tCCDL                      2,500       2       Column and column, same bank group
tRTP                       5,000       4       RD and PRE of that bank
RD to WR                   11,500      10      tCL + burst + 2 CK - tWL, any banks of the PC
WR to RD, other group      8,750       7       tWL + burst + tWTRS
WR to RD, same group       13,750      11      tWL + burst + tWTRL
WR to PRE                  22,250      18      tWL + burst + tWR, that bank
tRFCpb                     160,000     128     REFpb and any command to that bank
tRFCab                     350,000     280     REFab and any command
tRREFD                     8,000       7       REFpb and the next ACT or REFpb of another bank
tXS                        360,000     288     SRX and any command
tCKESR                     15,000      12      SRE and SRX
tMRD                       15,000      12      MRS and any command
tREFI                      3,900,000   3,120   Refresh interval at the 1x rate
========================== =========== ======= ======================================================

A RD or WR with auto-precharge starts its precharge at the later of (column + tRTP) for a read or
(column + WR to PRE) for a write, and (ACT + tRAS). The next ACT of that bank waits tRP after that point.

Address map
-----------

The byte address is cut into fields, and then the five bank-select bits are hashed.

========= ==============================================
Bits      Field
========= ==============================================
4:0       Byte in the 32-byte column
6:5       Column bits 1:0, the position in the chunk
7         Pseudo-channel
9:8       Bank group
12:10     Column bits 4:2
14:13     Bank
29:15     Row (ROW_W bits from bit 15; a 14-bit row leaves bit 29 unused and it must be zero)
31:30     Stack ID (SID)
========= ==============================================

Each hashed bit is XORed with the parity of the row under its own mask: PC with MASK_PC, BG0 with MASK_BG0,
BG1 with MASK_BG1, BA0 with MASK_BA0 and BA1 with MASK_BA1. The masks cover row bits only, so every column of a
row lands in one bank and the map stays one to one. The reset masks are 0x0421, 0x0842, 0x1084, 0x2108 and
0x4210, which rotate consecutive rows across PC, bank group and bank. The SID is not hashed. The bank index
inside a PC is SID*16 + BG*4 + BA.

An address whose SID is not below NUM_BANKS/16 is a decode error. Because a burst cannot cross 4 KB, a burst is
either wholly mapped or wholly unmapped.

AXI behaviour
-------------

Readiness and limits
~~~~~~~~~~~~~~~~~~~~

No AXI channel accepts a transfer during reset or before READY. At most 128 reads are outstanding, from the AR
handshake to the last R beat, and at most 64 writes, from the AW handshake to the B handshake. At the limit the
channel holds its ready low until a transaction completes.

Bursts
~~~~~~

Every burst type and size is supported. A burst is split into chunks. A chunk is the run of consecutive beats
of the burst that fall in one 128-byte block, so a FIXED burst is one chunk and a WRAP burst that returns to its
first block makes a second chunk there.

- Read data. An R beat carries its bytes on the lanes of its address, and the other lanes are undefined.
  RLAST is set on the last beat of the burst.
- Write data. A later beat of one chunk overwrites earlier bytes of that chunk. Bytes with clear strobes are not
  written. A chunk with no strobe set does not reach the DRAM.
- B is sent once every chunk of the burst has been accepted by a pseudo-channel queue. B responses follow AW
  order.

Responses
~~~~~~~~~

=============================== =========================================================
Case                            Response
=============================== =========================================================
Mapped read or write            OKAY on every R beat, OKAY on B
Unmapped read (decode error)    DECERR on every beat, the burst keeps its place in its ID
Unmapped write                  The beats are consumed, B is DECERR
Exclusive access (AxLOCK set)   Handled as a normal access, OKAY (exclusives are not supported)
=============================== =========================================================

A decode error also sets the sticky error bit and records the address (see the register description).

Ordering
--------

Order is defined per pseudo-channel at queue acceptance. Chunks of reads enter the queues in AR order and
chunks of writes in AW order. When a read chunk and a write chunk enter one PC queue in the same clock, the
write is older. The block guarantees the following at its ports.

- Same-ID reads return in AR order, although the two pseudo-channels and the queues reorder internally. Reads of
  different IDs return in any order, and their beats are never interleaved inside one chunk.
- B responses are returned in AW order.
- Writes to one byte take effect in AW order, whatever their IDs.
- A read returns, for each byte, the data of the newest write to that byte that was accepted before the read.
  Seen from the port this means: a write whose B was received before the read's AR handshake is always visible
  to the read (or a newer write is). A write whose first W beat is handshaked after the read's last R beat is
  never visible. For a write between those two points the outcome is free: the read may return that write's
  data or the older data, and the testbench accepts either, provided the value is that of one write in the
  allowed range or the initial contents.
- There is no ordering between reads and writes of one ID beyond the rule above, as AXI4 allows.

Inside a PC the rules are kept per 32-byte column. A read takes the youngest older write of each of its columns
(by copy when that write holds the column whole), a write's WR waits for every older read and write of the
column, a merge keeps the added columns' hazards, and a read-merge-write read takes its write's place in the
order. Requests to different columns are never ordered against each other.

Rules inside a pseudo-channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ordering protocol and the queue and scheduler pipeline were model-checked (make model). The models hold
with the rules below, and each rule marked as required fails its model when taken out.

- A read forwards or waits, decided once at its allocation, from the youngest older write whose column is
  still pending. If that write holds the column whole (all 32 strobes, or filled by read-merge-write), the
  read copies the column. If the column is partial and not yet filled, the read waits for its WR and reads the
  DRAM. If no older write is pending, the read goes to the DRAM.
- Allocation sees the column commands and copies of the same clock, so no hazard bit is set against a column
  that issues in that clock.
- A write entry is not freed while it owes a forwarding copy (required). A forwarded column counts as issued
  when its copy is done.
- A copy reads the write buffer in a clock in which no WR needs that column position's read port, keeps the
  column in a register, and writes the read buffer in a clock in which no read data needs its write port. A
  copy that has lost a port for four clocks in a row gets its column position held free by the scheduler, which
  frees the write-buffer port at once and the read-buffer port one read latency later. Copies owed at one
  position are served oldest read first, so the clock that a hold frees goes to the copy that caused it.
- A merge ORs the new chunk's hazard bits into the target entry (required). The bits are computed without the
  target entry, so a merge never waits on itself. Every read accepted into a chunk closes that chunk's write
  entries to merging, and so does a column command of the entry in the same clock.
- A write entry with a partial column is in read-merge-write from its allocation until its last partial column
  is filled, and it takes no merge in that time.
- An RMW read takes its write's place in the order (required). It copies that write's WAW bits, forwards only
  from the youngest older write when that write is whole, and never waits on its own write or a younger one.
  It is not in the reorder list, and its entry is freed when its data has been merged into the write.
- An RMW read is allocated before every read chunk accepted after its write, and it starts with the age of its
  write entry. A write chunk with a partial column never merges, so an entry has partial columns only from its
  allocation. No read chunk enters the queue while a write entry has an unfilled partial column and no RMW
  read, and a read chunk and a write chunk with a partial column never enter in the same clock. A write chunk
  with a partial column enters only while more read entries are free than write entries wait for their RMW
  read, so an RMW read never waits for an entry. Once a read chunk has waited with a read entry free for it,
  no write chunk with a partial column enters until that read chunk is taken. Otherwise a write chunk with a
  partial column for which a write entry is free goes ahead of a read chunk offered in the same clock.
- RMW read entries are granted to the oldest partial write without an RMW read first (required). Any other
  order deadlocks with two partial writes to one column at a reserve of one, or three at a reserve of two. An
  RMW read takes a reserved entry first, and an AXI read never takes a reserved entry.
- A scheduler candidate can be up to three clocks old, so stage 3 skips any candidate that matches, by
  direction, entry and column, the grant on the port this clock or a grant of the two clocks before (required).
  With one clock of history an RD and a WR each issue twice, and the open-page policy needs the third clock.
- In the reorder list a chunk leaves its ID list when the R drain picks it, because the drain returns beats in
  pick order. A chunk that links behind a tail picked in the same clock becomes head directly (required).

Read-merge-write
~~~~~~~~~~~~~~~~

A write column with missing strobes needs the old data, because HBM3 has no write data mask. The controller
reads the column into a read entry, merges the new bytes, and writes the whole column back. This is atomic
against every later access to the column. RMW read entries are granted to the oldest unfilled partial write
first, and at least one read entry stays reserved for them. RMW_RESERVE sets how many, up to QUEUE_DEPTH - 1,
because one read entry is always left to AXI reads. A read chunk offered after a partial write chunk waits
until that write's RMW read has its entry, which takes a few clocks, so that the RMW read ranks ahead of it.

Scheduling
----------

Each PC issues its column commands in one direction at a time. In read mode it issues only RD and in write
mode only WR, so the direction of the column commands on the port shows the mode. Within a mode the column
slots serve row hits. Entries are ranked by urgency, then age, and this rank is what "older" means below.
Taking an RMW read as accepted with its write, a column waits only for entries accepted before its own, and
within a direction the rank is the order of acceptance, because an RMW read is allocated before every read
accepted after its write. An entry's age never falls below that of an entry accepted after it, so an urgent
entry waits only for urgent entries (the RMW read of an urgent write from the second clock after its
allocation).

Read/write mode
~~~~~~~~~~~~~~~

The mode rules use these terms, each taken from the queue state of one clock:

- A column may issue when its data is whole (for a write), no older access to the same column holds it back,
  and refresh does not hold its bank. Refresh holds a bank at the forced level outside a yield, and every bank
  during the all-bank fallback and from the start of a self-refresh entry to the end of its exit.
- An entry is live when it has a column that may issue, unless its bank is open, the entry misses the open
  row, and an entry of the other direction with a column that may issue hits it.
- W is the number of write entries with a column that may issue, leaving out columns on the port in that clock
  and columns kept off their bank by an urgent entry (see urgency). The high and low watermarks are the
  fields of WATERMARK.
- An entry counts as urgent when it is urgent as described under the age cap and has a column that may issue.

The PC switches as follows:

- From read mode to write mode when no read entry is urgent, some write entry is live, and either W is at
  least the high watermark or no read entry is live. The write entries that are live in that clock form the
  write batch. An entry leaves the batch in the first clock in which it is not live.
- From write mode to read mode when no write entry is urgent, some read entry is live, and either no write
  entry is live, or W is at most the low watermark and no entry of the batch is live.
- When entries of one direction only are urgent, the PC switches to that direction and stays there. When both
  directions have urgent entries, it stays in its mode for 31 clocks after the first clock of the mode and then
  switches.
- The switch at the end of the dwell waits while an urgent entry of the mode, for which an ACT went out in a
  clock of the mode, still hits the row that ACT opened and has a column that may issue and is not on the
  port. The mode is extended this way for at most E clocks in which both directions have urgent entries after
  the dwell, E being the window extension of the age cap (13 clocks in the default set). A row opened late in a
  window therefore serves its chunk before the urgent entries of the other direction may close it.

The first column command of the new mode can reach the port four clocks after the queue state that caused the
switch. Because the batch must drain before the low watermark can end write mode, a read queue that never runs
dry cannot leave the youngest writes of a batch waiting for urgency.

Row commands of both directions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank group offers the row slot one ACT or PRE. In each direction the group takes the oldest of its
entries that wait for one, with urgent entries taken as older than every entry that is not urgent. When both
directions have such an entry, the group offers the current mode's entry, unless only the other direction's
entry is urgent, and then it offers that one. The bank groups are taken in an order that rotates by one group
every clock. While an urgent entry waits for a row command, the order starts instead at the bank group of the
oldest one, taken from the current mode's direction when both directions have one. Among the offered commands
that are legal in the clock, the row slot takes the first urgent one in this order, and otherwise the first
one.

A PRE for an entry is on the row slot three clocks after the queue state that picked it, and only if the entry
still needs it in the queue state one clock later. The queue state of the clock of an ACT does not yet show the
hits on the row it opens, so no row is precharged on that state alone, whatever tRAS holds.

For example, when a read and a write to banks of one bank group each wait for a legal row command and neither
is urgent, the one of the current mode goes first. The mode that decides is the one that selects the column
commands of the same clock. When the two wait in different bank groups and neither is urgent, the order is
free. A forced refresh request goes ahead of all of these, and an unforced one waits until none of them wants
the row slot.

Age cap
-------

Every request completes within the age cap, a register of 10,240 clocks by default. The wait of a request is
the number of counted clocks after the clock in which its chunk is accepted into a PC queue and before the
clock of its last column command. A column served by a forwarding copy counts as issued in the clock its copy
completes. A request whose wait reaches the cap while it still has a column to issue sets the sticky AGE_CAP
error bit. The wait seen at the AXI port adds the split, the R drain and any R backpressure from the master.

Every clock counts except the following, which are left out of the wait of every request of the PC:

- An update clock, in which phy_update_req, phy_update_ack or ctrl_update_req is set at the port. A
  PHY-initiated update therefore runs from the clock its request rises to the last clock its ack is set, so
  its quiesce and any forced refresh before the ack are left out. When the PHY raises the next request one clock
  after dropping the last, the ack is still set in the clock the request is low, and no clock of the train
  counts.
- A self-refresh clock of the PC, from the clock after its SRE on the row slot to the last clock of tXS after
  its SRX, which is the SRX clock plus tXS rounded up to whole clocks (144 clocks in the default set).

The quiesce before a controller-initiated update counts, because ctrl_update_req rises only once the channel is
quiet, and so do the clocks in which a PC waits for its SRE. The service time below covers both.

Urgency
~~~~~~~

An entry turns urgent when its wait reaches AGE_CAP minus the service time S. An RMW read counts the wait of
its write, so the two turn urgent together. Urgent entries of one direction are served oldest first, ahead of
everything but a forced refresh:

- the oldest urgent entry that needs an ACT gets the row slot three clocks after a queue state in which its
  bank is closed and past its own timers, when the ACT is legal in the clock before and no forced refresh waits then;
- the oldest urgent row hit that no older urgent entry of its direction holds off its bank (see below) has a
  column on slot 0 three clocks after the queue state, when the mode of the next clock is its direction,
  slot 0 may serve its bank in the clock before, and one of its columns has not gone to the port
  meanwhile. Both column slots try its bank group first, so younger urgent entries of other bank groups
  take only the slot it leaves;
- an urgent entry may precharge a row that still has hits, and columns of non-urgent entries and of younger
  urgent entries of its direction stay off its bank until the PRE has gone;
- a row is not precharged for an urgent entry while an older urgent entry of its direction, with a column
  still to issue, hits it, nor while an urgent entry of the other direction hits it with a column that may
  issue and the mode is that direction;
- no row is opened for a non-urgent entry of a bank where an urgent entry waits;
- unforced refresh waits while an urgent entry needs an ACT or a PRE;
- urgent entries hold the read/write mode against the watermarks, and a row opened for one of them extends
  the mode past its dwell (see read/write mode).

In the first two rules and the refresh rule an entry is urgent with a column that may issue, and oldest means
first in rank among such entries of its direction (for the row hit, among those that hit their row and have a
column that is not on the port). Older in the precharge rules means earlier in rank, and a column still to
issue includes one that waits for a hazard or a fill. Each precharge or column rule holds an entry back
either for an entry accepted before it or for a column that may issue, and a column waits only for entries
accepted before its own (see scheduling). The earliest waiting entry is therefore never held back by
another queued entry, and the rules cannot wait on one another in a cycle. When both directions
have an urgent entry with a column that may issue, the ACT rule applies to the direction of the mode in the
next clock. An urgent ACT never reaches the row slot in a clock of the other direction's mode while the queue
state that set that mode has an urgent entry of the other direction with a column that may issue. A row opened
for an urgent entry while both directions have urgent entries is therefore opened in its own mode, and the
window extension covers it.

With urgent entries in both directions the mode alternates. Each direction keeps the mode for a dwell of 31
clocks and the switch takes one more, so a window lasts M = 32 clocks, or up to M + E when it is extended.
The scheduler pipeline leaves 30 clocks of a window for the commands of one chunk. Urgent entries are
therefore served oldest first within a direction only, and S covers the windows.

S is the worst-case time from the clock an entry turns urgent to its last column command, in counted clocks.
It follows the timing registers and QUEUE_DEPTH (D below). The worst case has both queues full of chunks of
four columns on the entry's bank, each to its own row, and refresh at the 4x rate. Row commands sit on even
slots, so a count of x slots takes h(x) = ceil(x / 2) clocks. WR to PRE, WR to RD and RD to WR are the
registers of those names.

S uses the limits as the controller applies them. A same-group limit acts as at least its other-group
partner, because tRRDS and WR to RD of the other group hold between every two banks of the PC, so L and U take
the larger of each pair. Two columns to one bank never share a clock, so the column spacing c counts a tCCDL
below two slots as two.

============================ ==================================================================
Term                         Clocks
============================ ==================================================================
c, column spacing (slots)    max(tCCDL, 2)
P, precharge                 h(max(tRP, 6))
Q, closed bank to ACT        max(P, h(tRREFD) + 3)
O_R, read row open           h(max(tRAS, tRCD + 3 c + tRTP))
O_W, write row open          h(max(tRAS, tRCD + 3 c + WR to PRE))
L, ACT spacing               max(h(tRC), h(max(tRRDL, tRRDS)), h(tFAW))
C_R and C_W, row cycles      max(L, O_R + Q) and max(L, O_W + Q)
U, turnaround                h(max(WR to RD same group, WR to RD other group, RD to WR))
E, window extension          h(tRCD + 3 c) + 4
R, rows                      D x max(C_R + C_W + 2 U, 2 M + E)
H, bank free for refresh     max(h(tRC), max(O_R, O_W) + P)
T, forced burst              8 x (5 + max(5, h(tRREFD) + 3)) + h(tRREFD) + h(tRFCpb)
F, refresh per tick          H + max(T, h(tRFCab)) + M + E
A, events that come once     h(tRFCab) + 1 + 2 x 96
I, 4x tick interval          tREFI shifted right by three bits
G, one chunk in a window     max(h(max(tRAS, tRTP, WR to PRE)) + Q, h(tRC)) + h(tRCD + 3 c)
============================ ==================================================================

S = R + A + n F, with n the smallest count from 1 to 32 for which R + A + n F < n I.

The terms come from these steps:

- The entries ranked ahead of the urgent entry are fixed once it turns urgent, because urgent entries rank
  by allocation and an entry allocated later never ranks ahead of it again. Each of them is served while it
  is the oldest of its direction, and the oldest waits only for columns of entries accepted before it, which
  are of the other direction. No urgent entry of its direction closes the row of the oldest, younger urgent
  entries keep their columns off its bank while it waits for a PRE, and an entry whose row it closes is
  counted in its own turn, so every chunk is counted once. A non-urgent miss may close the row of an urgent
  entry whose columns wait for the other direction, which costs that entry no more than the row cycle that
  S charges every chunk.
- An RMW read ranks behind only reads accepted before its write, and a write chunk with a partial column
  enters only while a read entry is free for its RMW read. The reads that the entry and the writes ranked
  ahead of it wait for, their RMW reads included, are therefore among at most D read chunks, so neither
  direction has more than D chunks to serve before the entry.
- Each of the at most D chunks of the entry's direction, its own included, costs one row cycle of each
  direction with their turnarounds while the two directions are served in turn. When both directions hold
  urgent entries it costs one window of each direction instead. A chunk whose ACT goes out in a window ends
  in it, because the window extends by at most E for it. A window with an extension completes two chunks of
  its direction, because the first chunk of a window ends within the dwell when G is 30 or less. The own
  direction therefore costs M per chunk and the other direction M + E.
- Unforced refresh waits while the oldest urgent entry needs an ACT. The scheduler sees that need up to three
  clocks after the bank closes or the entry becomes the oldest, so a REFpb issued in that time holds the ACT
  for tRREFD. The ACT therefore comes within Q clocks of the later of those two events, unless L or forced
  refresh holds it longer.
- Each tick costs the bank at most one forced burst or one all-bank fallback, never both, because a bank
  reaches the forced level only at a tick and a REFab lowers every bank. A tick that forces more than 8 banks
  starts the fallback, so a burst refreshes at most 8 banks, each with at most a PRE and a REFpb. Forced
  refresh takes the row slot ahead of every queued row command, so the burst runs at the pace of the refresh
  unit given under the update acknowledge bound. The tRP after each PRE runs under the commands of other
  banks, except for the first bank, which H counts. The waiting bank may come last and then runs tRFCpb.
  The fallback closes every bank and runs tRFCab. Under load the fallback can follow every tick, because
  banks that stay open, or that unforced refresh does not reach, come to the forced level together. The
  window in which either starts is lost as well, with its extension. A window of S clocks holds at most
  floor(S / I) + 1 ticks, so n ticks cover S exactly when S < n I.
- At most once within S come a self-refresh entry whose SRE waits for the REFab paid before it
  (h(tRFCab) + 1) and two controller-update quiesces of 96 clocks. A controller-initiated quiesce waits for no
  refresh (see the PHY contract), so a tick inside it cannot make it longer.

With the default registers P = 6, Q = 7, O_R = 13, O_W = 18, C_R = 20, C_W = 25, U = 6 and E = 13, so a pair of
row cycles takes 57 clocks, less than the 77 of two windows with one extension. At depth 32, R = 2,464,
H = 24, T = 164, F = 233, A = 333 and I = 390, and n = 18 gives S = 2,797 + 4,194 = 6,991 < 7,020. At depth 16,
R = 1,232 and n = 10 give S = 3,895, and at depth 8, R = 616 and n = 7 give S = 2,580. The default cap
therefore gives a bound at every supported size, and an entry turns urgent after 3,249 clocks at depth 32,
6,345 at depth 16 and 7,660 at depth 8. G is 29 clocks.

The controller computes S from the registers. It is ready at most 40 clocks after the last timing write, and
until then the threshold is zero, which makes every entry urgent.

The bound holds when the PHY holds each update no longer than the specification allows and the registers give
one. They give none, and ERROR.AGE_BOUND is set in every clock from INIT_START on, when any of these holds:

- AGE_CAP is below S,
- no count n up to 32 closes the sum, which includes every setting whose refresh cannot keep up at the 4x
  rate (F of I or more),
- UPDATE_INTERVAL is between 1 and S - 1, because the quiesce before a controller-initiated update counts,
- G is above 30.

Where the registers give no bound because the cap is below S or no count n closes the sum, the threshold is
half of AGE_CAP (rounded down). The AGE_CAP error bit still reports every request that reaches the cap, but no
request is promised to finish within it. The testbench measures the wait of every entry from the
port events above and fails a run in which a wait reaches the cap while the registers give a bound, whatever
the timing set. An entry that waits through a clock without a bound is left out.

Refresh
-------

Each bank has a refresh debt between -8 and +8. A tREFI tick adds one to every bank, a REFpb lowers its bank by
one and a REFab lowers every bank by one. Where the timing set lets refresh keep up (see the debt bound) no
bank's debt leaves -8 to +8. A debt outside that range sets the sticky DEBT_LIMIT error bit, and a tick never
lifts a debt above +15. After reset every bank starts at the forced level (6), so the refresh owed
from before the reset is paid first.

Ticks and rate
~~~~~~~~~~~~~~

The rate is 1x below 85 C, 2x from 85 C and 4x from 95 C. On the way down the rate falls back only below
the threshold minus the hysteresis (2 C), clamped at zero. The thresholds and the hysteresis are fields of
TEMP. The rate takes the temperature input of the previous clock and is shown in STATUS.

The interval at a rate is tREFI (in slots) shifted right by the rate code plus one, in clocks. With the default
tREFI of 3,120 slots this is 1,560 clocks at 1x, 780 at 2x and 390 at 4x.

- Ticks are counted from READY. Each interval starts at the previous tick, or at READY for the first one.
- An interval ends with a tick in the first clock in which the clocks it has run, that clock included, reach
  the interval at the rate of that clock. The next interval starts after the tick from zero.
- A rate change applies to the interval under way. When the rate rises below the length that the interval has
  already run, the interval ends with a single tick in the first clock at the new rate. Owed ticks are never
  charged back, so a rate change never gives more than one tick, and two ticks are never closer together than
  the 4x interval.
- A tick in a clock from an SRE to its SRX, both included, adds nothing (see self-refresh).

Requests
~~~~~~~~

The refresh unit of a PC asks the scheduler for one row command at a time. A bank is a candidate in these
cases:

- it owes refresh (debt 1 or more), is closed and may take a REFpb, which it then gets,
- it is at the forced level (debt 6 or more) and open, and then gets a PRE,
- it is idle (no column of its own pending in the queues), closed, may take a REFpb and has a debt of -6 or
  more, and then gets a pulled-in REFpb that leaves it at -7 or above.

Candidates are ranked in three classes, and the request goes to the first class that has one:

1. banks at the forced level, busy or not,
2. owed banks below the forced level that are idle,
3. the other candidates, busy owed banks ahead of pulled-in ones by their debt.

An idle owed bank goes ahead of a busy one whatever their debts, because a REFpb holds a bank for tRFCpb and
would stall the requests queued for it. Within a class the highest debt wins, and among candidates of equal
debt the lowest bank index (SID * 16 + BG * 4 + BA) wins. A refresh command on the port in clock t was picked
from the debts after the commands and ticks of clock t - 5, the bank states of clock t - 4 and the queues of
clock t - 5. The pick is made again every clock, so a request that the scheduler cannot take is replaced as
soon as the state moves. No pull-in is requested while a REFab is due or a self-refresh entry runs, and
during an update only refresh at the forced level is requested (see the PHY contract).

A request for a bank at the forced level is forced. The scheduler takes a forced request in the first clock in
which it is legal, ahead of every queued row command, and keeps ACT and column commands away from the bank
(a PRE goes first even over pending row hits). An unforced request takes the row slot only when no queued row
command wants it. While a bank at the forced level is closed but may not take its REFpb yet, only forced
requests are made, because a REFpb of another bank would restart tRREFD for it.

When more than 8 banks are at the forced level and every bank is above -8, the unit holds every bank and
issues a PREA (when a bank is open) and then a REFab, both forced.

Debt bound
~~~~~~~~~~

A bank is forced at 6 and the limit is 8, so it must take a REFpb or a REFab before the third tick after the
one that forced it. Because ticks are at least one 4x interval apart (390 clocks), this leaves at least 1,170
clocks. Outside an update the unit refreshes every forced bank in a small part of that time (at most 8 PREs
and REFpbs, or one PREA and REFab). Updates delay the refresh only within these limits:

- A PHY-initiated update is acknowledged only once no bank is forced, and the PHY holds it for at most 1 us
  (400 clocks).
- A controller-initiated update starts only when no bank was forced in the clock before. Its quiesce takes at
  most 96 clocks, the PHY acknowledges it within 1 us, and refresh resumes 2 clocks after the ack, so a bank
  forced during it waits at most 498 clocks. A PHY request that comes meanwhile follows the controller
  update and then waits for the forced refresh before its ack, and no controller update starts while a bank
  is forced.

Refresh therefore resumes at least 670 clocks before a bank that an update delays could pass 8, which is far
more than the refresh of every forced bank takes, and the bound holds for every sensor step at 16, 32 and 48
banks.

A tREFI too short for the refresh commands breaks this bound, and the debts then climb past +8. We keep the
controller serving requests in that case with these rules, none of which acts while every debt is within -8
to +8, so they change nothing at the default registers:

- A tick never lifts a debt above +15. For a bank at +15 a tick adds nothing, unless a REFpb or REFab lowers
  the bank in the same clock.
- The sticky DEBT_LIMIT bit is set again in every clock in which a debt is outside -8 to +8, so a write that
  clears it while a debt stays out of range is followed by the bit being set.
- For the ranking of requests a debt above +8 counts as +8.
- Forced refresh yields. A REFpb of a bank at the forced level, or a REFab, that goes out in clock t after a
  debt was out of range in clock t - 1 starts a yield over clocks t + 1 to t + 1,024, unless a yield runs
  in clock t already. During a yield no bank is forced or held. Refresh issues no PRE and no fallback, and
  closed banks that owe refresh get unforced REFpbs, which take the row slot only when no queued row
  command wants it. The forced level applies again after the yield.

Without the yield every bank would stay at the forced level for good, and with a tREFI of 34 slots no ACT
would ever go out. With it, queued requests are served in the yields, and refresh goes on at the rate that
the timing and the traffic leave: a REFab or a forced REFpb between yields, and REFpbs in the free row
slots of each yield. The age cap is not promised while a debt is out of range.

Self-refresh
------------

Each PC enters and leaves self-refresh on its own. The DRAM refreshes itself in self-refresh, so the controller
counts no debt there.

Entry triggers
~~~~~~~~~~~~~~

A PC starts an entry when it is idle and either CTRL.SR_REQ is set or its idle count has reached SR_IDLE.
SR_REQ is one bit for both PCs. SR_IDLE of zero disables the idle trigger. No entry starts before READY, and
an entry under way issues nothing while a PHY update holds the channel.

A clock is idle for PC p when no AXI request is outstanding at the port (from the AR handshake to the last R
beat, and from the AW handshake to the B handshake, whatever the address) and no column of PC p is pending in
its queues. The whole port counts because the PC of a request is known only once its burst is split, and the
split can wait behind the other PC's traffic. Each PC keeps its own idle count. It counts idle clocks and
restarts at zero in every clock that is not idle, during an entry, in self-refresh and at the SRX. The count
sees the port and the queues one clock late.

Entry sequence
~~~~~~~~~~~~~~

1. The PC holds every bank, so no ACT goes out, and pays every positive debt. It uses a REFab (after a PREA when
   a bank is open) while more than 40 banks owe refresh and every bank is above -8, because one REFab then
   takes less time than a REFpb to each owed bank (tRFCab over tRREFD in the default set). Otherwise it issues
   REFpb (after a PRE when the bank is open) in the order of the previous section. No pull-in runs.
   During an entry, step 1 replaces the all-bank fallback.
2. It closes every bank with a PREA when any bank is open.
3. It issues SRE once every bank is closed and the timing set allows it.

If a tick makes a bank owe again before the SRE, the entry goes back to paying. A tick in one of the two
clocks before the SRE can still leave a debt of 1, which the self-refresh covers. Every command of the entry
is forced. Clearing SR_REQ during an entry does not stop it, and the PC then leaves self-refresh at once as
described below.

Requests during entry
~~~~~~~~~~~~~~~~~~~~~

A request that arrives during an entry cancels it. The PC returns to normal operation, the refresh commands
already issued stand, and the idle count starts again. A software request that is still set makes the PC start
a new entry once it is idle again.

The SRE is gated in the clock before it is issued, so no SRE follows a busy port. In port terms, with D = 2:

- If SRE goes out on PC p in clock t, every AR and AW handshake in a clock at or before t - D, to any address,
  has completed (last R beat or B handshake) in a clock at or before t - D.
- A request handshaked in clock t - 1 or t may meet the SRE. It is accepted, and the PC then leaves
  self-refresh as below before serving it.

Because a chunk reaches a PC queue only after its AXI handshake, a request accepted into a PC queue before the
SRE has gone out always cancels the entry.

In self-refresh
~~~~~~~~~~~~~~~

Only SRX is issued. Requests keep being accepted into the queues up to their capacity, and the AXI ready
signals do not depend on self-refresh. STATUS.PCn_IN_SR reads 1 from the SRE to the SRX, within a clock at
either end.

The PC starts SRX when a column is pending in its own queues, or when SR_REQ is clear and SR_IDLE is zero.
Traffic of the other PC does not wake it. The SRX goes out at the earliest tCKESR after the SRE.

Exit
~~~~

After the SRX no command goes out on the PC for tXS. Requests accepted meanwhile wait in the queue, and their
wait excludes the self-refresh exit as the age cap section states. The SRX sets every bank's
debt to zero and restarts the tick interval as a tick does, so the first tick after an SRX in clock x comes
in clock x plus the interval at the rate of that time. A pull-in after the exit therefore stops at -7 as it
does in normal operation. After tXS the PC resumes normal operation. The idle count
starts at zero, so with SR_REQ still set the PC enters again once it is idle.

Reset in self-refresh
~~~~~~~~~~~~~~~~~~~~~

A reset of the block leaves the DRAM in self-refresh, and the controller keeps no record of it. The PHY must
reset the DRAM before it raises phy_init_complete again, and the memory image is lost. Initialization then
runs as after power-up, and reads of addresses not written since the reset return undefined data.

Reset
-----

Reset clears every queue and the reorder state. Requests in flight are lost, including posted writes whose B
has been sent. The DRAM contents are not reset, and the DRAM may be in the middle of a command, so the default
initialization sequence begins with a wait that covers tRFCab and write recovery and then a PREA. The release of rst_n
reaches the logic through a two-flop synchronizer. PREADY rises after the third rising edge of clk that samples
rst_n high, so an access presented in the first clock after reset completes once the registers are out of
reset. The AXI channels stay not ready until READY is set.

Initialization
~~~~~~~~~~~~~~

Software loads the timing, map and table registers and sets INIT_START. The controller waits for
phy_init_complete, runs the initialization table on both pseudo-channels, opens the AXI port and sets READY.
The timing, map and table registers are locked from INIT_START on. Refresh starts when READY is set, and
every bank then starts at the forced debt level, so the refresh owed from before a reset is paid first.
PHY update requests are answered only from READY on.

Because refresh is owed from the forced level after a reset, software must set INIT_START soon enough that the
table ends within two refresh intervals of the reset's release (7.8 us at the 1x rate, 1.95 us at the 4x
rate). The controller cannot refresh before READY.

A table entry is one 32-bit word.

=========== ==================================================================
Bits        Field
=========== ==================================================================
31:30       Kind: 0 wait, 1 MRS, 2 PREA, 3 REFab
23:0        Wait in clocks (kind 0)
11:8        Mode-register number (kind 1)
7:0         Mode-register value (kind 1)
=========== ==================================================================

The default table has twelve entries: a wait of 149 clocks (tRFCab plus write to precharge, rounded up to
whole clocks), PREA, a wait of 6 clocks (tMRD), seven MRS writes (MR0 to MR6), and two REFab.

The table runs entries 0 to INIT_LEN - 1 in order. An INIT_LEN above 32 runs all 32 entries, and zero runs
none. Every entry other than a wait is issued exactly once on the row slot of each pseudo-channel. Each PC
issues it in the first clock that its own timing allows, so the two PCs can issue one entry in different
clocks, and the next entry starts only when both have issued it.

The spacing at the PHY port is exact, so that it can be checked:

- The reference clock R of a command entry is the clock in which the later of the two PCs issued the previous
  command entry. For the first command entry it is the first clock in which phy_init_complete is set and
  which is at least two clocks after the clock that completes the APB write setting INIT_START.
- With wait entries of N1 to Nk clocks between R and the command entry, each PC issues the command in clock
  R + 3 + N1 + ... + Nk, or in its first later clock in which the timing set allows the command. With no wait
  entry in between, the command follows R by 3 clocks.
- STATUS.READY is set in clock R + 2 + N1 + ... + Nk, with R the reference clock after the last command entry
  and N1 to Nk the waits that follow it. INIT_BUSY is set from the second clock after the clock that
  completes the INIT_START write, and it drops in the clock in which READY is set.

A wait of N clocks therefore adds exactly N clocks between the commands before and after it. A wait of zero
acts as a wait of one clock.

A command entry waits for every limit that an earlier entry started (tRP from the PREA that closed the banks,
tRFCab from the last REFab, tMRD from the last MRS). Every such limit started no later than R. With T the
largest of tRFCab, tMRD and tRP, or the six slots a PREA precharges at least, each PC therefore issues a
command entry at most max(3, h(T)) clocks after R plus the waits before it, where h(T) = ceil(T / 2).
Inside the controller the table request to a PC rises one clock before the earliest issue clock, and it is
held for at most max(1, h(T) - 2) clocks before that PC acknowledges it. With the default set T is 280 slots
and the bound is 138 clocks.
