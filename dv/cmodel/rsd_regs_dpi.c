#include "../../sw/rsd_hbmc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// The register tests take every offset and field from the software header, so a header that drifts from the
// block fails in simulation.

// CONTROL AND STATUS
int rsd_regs_ctrl(void) { return (int)RSD_REG_CTRL; }
int rsd_regs_status(void) { return (int)RSD_REG_STATUS; }
int rsd_regs_error(void) { return (int)RSD_REG_ERROR; }
int rsd_regs_error_enable(void) { return (int)RSD_REG_ERROR_ENABLE; }
int rsd_regs_decode_addr(void) { return (int)RSD_REG_DECODE_ADDR; }
int rsd_regs_config(void) { return (int)RSD_REG_CONFIG; }

int rsd_regs_ctrl_init_start(void) { return (int)RSD_CTRL_INIT_START; }
int rsd_regs_ctrl_sr_req(void) { return (int)RSD_CTRL_SR_REQ; }
int rsd_regs_ctrl_policy_shift(void) { return RSD_CTRL_POLICY_SHIFT; }
int rsd_regs_ctrl_policy_mask(void) { return (int)RSD_CTRL_POLICY_MASK; }
int rsd_regs_ctrl_counter_clear(void) { return (int)RSD_CTRL_COUNTER_CLEAR; }
int rsd_regs_policy_closed(void) { return (int)RSD_POLICY_CLOSED; }
int rsd_regs_policy_open(void) { return (int)RSD_POLICY_OPEN; }
int rsd_regs_policy_adaptive(void) { return (int)RSD_POLICY_ADAPTIVE; }

int rsd_regs_status_ready(void) { return (int)RSD_STATUS_READY; }
int rsd_regs_status_init_busy(void) { return (int)RSD_STATUS_INIT_BUSY; }
int rsd_regs_status_in_update(void) { return (int)RSD_STATUS_IN_UPDATE; }
int rsd_regs_status_pc_in_sr(int pc) { return (int)(pc == 0 ? RSD_STATUS_PC0_IN_SR : RSD_STATUS_PC1_IN_SR); }
int rsd_regs_status_rate_shift(int pc) { return pc == 0 ? RSD_STATUS_PC0_RATE_SHIFT : RSD_STATUS_PC1_RATE_SHIFT; }
int rsd_regs_status_rate_mask(void) { return (int)RSD_STATUS_RATE_MASK; }

int rsd_regs_error_decode(void) { return (int)RSD_ERROR_DECODE; }
int rsd_regs_error_debt_limit(void) { return (int)RSD_ERROR_DEBT_LIMIT; }
int rsd_regs_error_age_cap(void) { return (int)RSD_ERROR_AGE_CAP; }
int rsd_regs_error_update_long(void) { return (int)RSD_ERROR_UPDATE_LONG; }
int rsd_regs_error_age_bound(void) { return (int)RSD_ERROR_AGE_BOUND; }

// TIMING
int rsd_regs_timing(int n) { return (int)RSD_REG_TIMING(n); }
int rsd_regs_num_timings(void) { return RSD_NUM_TIMINGS; }

// Timing index by the order of the register description, so a renumbered define shows up.
int rsd_regs_timing_index(int n) {
  static const int index[RSD_NUM_TIMINGS] = {
      RSD_TIMING_RCD,    RSD_TIMING_RP,     RSD_TIMING_RAS,    RSD_TIMING_RC,    RSD_TIMING_RRDS,
      RSD_TIMING_RRDL,   RSD_TIMING_FAW,    RSD_TIMING_CCDL,   RSD_TIMING_RTP,   RSD_TIMING_RD2WR,
      RSD_TIMING_WR2RDS, RSD_TIMING_WR2RDL, RSD_TIMING_WR2PRE, RSD_TIMING_RFCPB, RSD_TIMING_RFCAB,
      RSD_TIMING_RREFD,  RSD_TIMING_XS,     RSD_TIMING_CKESR,  RSD_TIMING_MRD,   RSD_TIMING_REFI};
  return (n >= 0 && n < RSD_NUM_TIMINGS) ? index[n] : -1;
}

// ADDRESS MAP
int rsd_regs_mask(int n) {
  switch (n) {
    case 0: return (int)RSD_REG_MASK_PC;
    case 1: return (int)RSD_REG_MASK_BG0;
    case 2: return (int)RSD_REG_MASK_BG1;
    case 3: return (int)RSD_REG_MASK_BA0;
    case 4: return (int)RSD_REG_MASK_BA1;
    default: return -1;
  }
}

// POLICY
int rsd_regs_temp(void) { return (int)RSD_REG_TEMP; }
int rsd_regs_sr_idle(void) { return (int)RSD_REG_SR_IDLE; }
int rsd_regs_watermark(void) { return (int)RSD_REG_WATERMARK; }
int rsd_regs_age_cap(void) { return (int)RSD_REG_AGE_CAP; }
int rsd_regs_rmw_reserve(void) { return (int)RSD_REG_RMW_RESERVE; }
int rsd_regs_update_interval(void) { return (int)RSD_REG_UPDATE_INTERVAL; }
int rsd_regs_idle_close(void) { return (int)RSD_REG_IDLE_CLOSE; }
int rsd_regs_init_len(void) { return (int)RSD_REG_INIT_LEN; }

int rsd_regs_temp_2x_shift(void) { return RSD_TEMP_2X_SHIFT; }
int rsd_regs_temp_4x_shift(void) { return RSD_TEMP_4X_SHIFT; }
int rsd_regs_temp_hyst_shift(void) { return RSD_TEMP_HYST_SHIFT; }
int rsd_regs_watermark_high_shift(void) { return RSD_WATERMARK_HIGH_SHIFT; }
int rsd_regs_watermark_low_shift(void) { return RSD_WATERMARK_LOW_SHIFT; }

// INIT TABLE
int rsd_regs_table(int n) { return (int)RSD_REG_TABLE(n); }
int rsd_regs_table_depth(void) { return RSD_TABLE_DEPTH; }
int rsd_regs_table_wait(int clocks) { return (int)RSD_TABLE_WAIT(clocks); }
int rsd_regs_table_mrs(int mr, int value) { return (int)RSD_TABLE_MRS(mr, value); }
int rsd_regs_table_prea(void) { return (int)RSD_TABLE_PREA; }
int rsd_regs_table_refab(void) { return (int)RSD_TABLE_REFAB; }

// ACTIVITY COUNTERS
int rsd_regs_counter(int pc, int n) { return (int)RSD_REG_COUNTER(pc, n); }
int rsd_regs_num_counters(void) { return RSD_NUM_COUNTERS; }

int rsd_regs_counter_index(int n) {
  static const int index[RSD_NUM_COUNTERS] = {
      RSD_COUNTER_READS,  RSD_COUNTER_WRITES,   RSD_COUNTER_ACT,    RSD_COUNTER_PRE,
      RSD_COUNTER_REFPB,  RSD_COUNTER_REFAB,    RSD_COUNTER_ROW_HITS, RSD_COUNTER_FORWARDS,
      RSD_COUNTER_MERGES, RSD_COUNTER_RMWS,     RSD_COUNTER_TURNAROUNDS, RSD_COUNTER_BUSY_SLOTS};
  return (n >= 0 && n < RSD_NUM_COUNTERS) ? index[n] : -1;
}

#ifdef __cplusplus
}
#endif
