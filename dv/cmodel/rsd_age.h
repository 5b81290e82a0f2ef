#ifndef RSD_AGE_H
#define RSD_AGE_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// SETUP AND RESET
void rsd_age_init(int num_banks, int queue_depth, int row_bits);
void rsd_age_reset(void);
void rsd_age_apb_write(int offset, int data, int strb);
void rsd_age_apb_read(int offset, int data);

// PORT EVENTS OF ONE CLOCK, IN THIS ORDER
void rsd_age_clock(long long clock, int update, int row_valid, int row_cmd0, int row_cmd1);
void rsd_age_row(int pc, int cmd, int bank, int row);
void rsd_age_aw(int addr, int len, int size, int burst);
void rsd_age_w(const svBitVecVal *data, const svBitVecVal *strb, int last);
void rsd_age_ar(int id, int addr, int len, int size, int burst);
void rsd_age_col(int port, int write, int bank, int col);
void rsd_age_wdata(int port, const svBitVecVal *data);
void rsd_age_rdata(int port, const svBitVecVal *data);
void rsd_age_r(int id, const svBitVecVal *data, int handshake);
void rsd_age_clock_end(void);

// RESULTS
const char *rsd_age_message(void);
long long rsd_age_wait_max(int pc, int write);
long long rsd_age_served(int pc, int write);
long long rsd_age_by_copy(int pc);
long long rsd_age_free_order(int pc);
long long rsd_age_exempted(void);
int rsd_age_cap(void);
long long rsd_age_service_time(void);
long long rsd_age_window_chunk(void);
const char *rsd_age_bound_note(void);
long long rsd_age_no_bound_clocks(void);
long long rsd_age_bound_reads(void);
int rsd_age_bound_expected(void);
long long rsd_age_stall(int pc);

#ifdef __cplusplus
}
#endif

#endif
