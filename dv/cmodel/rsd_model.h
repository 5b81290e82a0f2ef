#ifndef RSD_MODEL_H
#define RSD_MODEL_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// SETUP AND RESET
void rsd_model_init(int num_banks, int row_bits, int settle_cycles, int zero_fill);
void rsd_model_set_masks(int mask_pc, int mask_bg0, int mask_bg1, int mask_ba0, int mask_ba1);
void rsd_model_reset(long long cycle);

// AXI HANDSHAKES
const char *rsd_model_aw(int id, int addr, int len, int size, int burst, long long cycle);
const char *rsd_model_w(const svBitVecVal *data, const svBitVecVal *strb, int last, long long cycle);
const char *rsd_model_b(int id, int resp, long long cycle);
const char *rsd_model_ar(int id, int addr, int len, int size, int burst, long long cycle);
const char *rsd_model_r(int id, const svBitVecVal *data, int resp, int last, long long cycle);

// QUERIES
int rsd_model_reads_outstanding(void);
int rsd_model_writes_outstanding(void);
const char *rsd_model_final(void);
long long rsd_model_checked_bytes(void);
long long rsd_model_free_order_bytes(void);

// MEMORY CONTENTS
int rsd_model_pattern_byte(int pc, int sid, int bg, int ba, int row, int col, int byte);
int rsd_model_initial_byte(int addr);

#ifdef __cplusplus
}
#endif

#endif
