// Default HBM3 timing set in picoseconds and its derived slot counts.
// CLOCKS
// One controller clock is four CK at 1.6 GHz and holds two 1.25 ns slots.
localparam integer RSD_CK_PS = 625;
localparam integer RSD_CLOCK_PS = 2500;
localparam integer RSD_SLOT_PS = 1250;

// GIVEN BY THE REQUIREMENTS
localparam integer RSD_TRCD_PS = 14000;
localparam integer RSD_TRP_PS = 14000;
localparam integer RSD_TCL_PS = 14000;
localparam integer RSD_TRC_PS = 45000;
localparam integer RSD_TREFI_PS = 3900000;
localparam integer RSD_TRFCAB_PS = 350000;

// ROW TIMINGS
// tRAS is tRC less tRP so that the three given figures agree.
localparam integer RSD_TRAS_PS = RSD_TRC_PS - RSD_TRP_PS;
// tRRDS of one clock and tFAW of six clocks let a PC open 0.6 rows per clock.
localparam integer RSD_TRRDS_PS = 2000;
// tRRDL from HBM3 devices of the 6.4 Gb/s class.
localparam integer RSD_TRRDL_PS = 4000;
// tFAW at the low end of HBM3 devices, no more than the 15 ns the gather budget allows.
localparam integer RSD_TFAW_PS = 15000;

// COLUMN TIMINGS
// BL8 at 6.4 Gb/s occupies the bus for 2 CK.
localparam integer RSD_TBURST_PS = 2 * RSD_CK_PS;
localparam integer RSD_TCCDS_PS = 2 * RSD_CK_PS;
localparam integer RSD_TCCDL_PS = 4 * RSD_CK_PS;
// Write latency of 8 CK, the HBM3 setting used with tCL of 14 ns.
localparam integer RSD_TWL_PS = 8 * RSD_CK_PS;
// Two CK of bus turnaround between read data and write data.
localparam integer RSD_TRTW_GAP_PS = 2 * RSD_CK_PS;
localparam integer RSD_TWR_PS = 16000;
localparam integer RSD_TRTP_PS = 5000;
localparam integer RSD_TWTRS_PS = 2500;
localparam integer RSD_TWTRL_PS = 7500;

// Column-to-column limits counted from command to command.
localparam integer RSD_TRD2WR_PS = RSD_TCL_PS + RSD_TBURST_PS + RSD_TRTW_GAP_PS - RSD_TWL_PS;
localparam integer RSD_TWR2RDS_PS = RSD_TWL_PS + RSD_TBURST_PS + RSD_TWTRS_PS;
localparam integer RSD_TWR2RDL_PS = RSD_TWL_PS + RSD_TBURST_PS + RSD_TWTRL_PS;
localparam integer RSD_TWR2PRE_PS = RSD_TWL_PS + RSD_TBURST_PS + RSD_TWR_PS;

// REFRESH AND POWER
// tRFCpb of HBM3 devices of 16 Gb per channel.
localparam integer RSD_TRFCPB_PS = 160000;
// Minimum spacing from a per-bank refresh to an ACT or refresh of another bank.
localparam integer RSD_TRREFD_PS = 8000;
// Self-refresh exit to the first valid command is tRFCab plus 10 ns.
localparam integer RSD_TXS_PS = RSD_TRFCAB_PS + 10000;
// Minimum time in self-refresh before exit.
localparam integer RSD_TCKESR_PS = 15000;
// Mode-register write to any following command.
localparam integer RSD_TMRD_PS = 15000;

// DERIVED SLOT COUNTS
// Every count rounds up, so a derived count never shortens a timing.
localparam integer RSD_TRCD_SL = (RSD_TRCD_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRP_SL = (RSD_TRP_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRAS_SL = (RSD_TRAS_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRC_SL = (RSD_TRC_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRRDS_SL = (RSD_TRRDS_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRRDL_SL = (RSD_TRRDL_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TFAW_SL = (RSD_TFAW_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TCCDS_SL = (RSD_TCCDS_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TCCDL_SL = (RSD_TCCDL_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRTP_SL = (RSD_TRTP_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRD2WR_SL = (RSD_TRD2WR_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TWR2RDS_SL = (RSD_TWR2RDS_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TWR2RDL_SL = (RSD_TWR2RDL_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TWR2PRE_SL = (RSD_TWR2PRE_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRFCPB_SL = (RSD_TRFCPB_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRFCAB_SL = (RSD_TRFCAB_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TRREFD_SL = (RSD_TRREFD_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TXS_SL = (RSD_TXS_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TCKESR_SL = (RSD_TCKESR_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
localparam integer RSD_TMRD_SL = (RSD_TMRD_PS + RSD_SLOT_PS - 1) / RSD_SLOT_PS;
// tREFI rounds down, so refresh is never owed late.
localparam integer RSD_TREFI_SL = RSD_TREFI_PS / RSD_SLOT_PS;

// UPDATE AND LATENCY LIMITS
localparam integer RSD_UPDATE_ACK_MAX = 96;  // clocks from update request to ack
localparam integer RSD_UPDATE_HOLD_MAX_PS = 1000000;  // longest update the PHY may hold

