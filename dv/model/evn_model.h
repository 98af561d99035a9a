// ============================================================================
// evn_model.h : C transaction model of the pooling engine
// ============================================================================

#ifndef EVN_MODEL_H
#define EVN_MODEL_H

#include <stdint.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define EVN_HAVE_SVDPI 1
#endif
#endif
#ifndef EVN_HAVE_SVDPI
typedef uint32_t svBitVecVal;
#endif

// ============================================================================
// Memories and errors
// ============================================================================
void     evn_model_reset(void);
void     evn_model_engine_reset(void);
void     evn_model_set_build(uint32_t channels, uint32_t banks);
void     evn_model_host_write8(unsigned long long addr, uint8_t value);
uint8_t  evn_model_host_read8(unsigned long long addr);
void     evn_model_host_error(unsigned long long addr);
void     evn_model_host_write_error(unsigned long long addr);
void     evn_model_dev_write(unsigned long long byte_addr, const svBitVecVal *data, const svBitVecVal *mask);
uint8_t  evn_model_dev_read8(unsigned long long byte_addr);
void     evn_model_set_table(uint32_t id, unsigned long long base_bytes, uint32_t rows, uint32_t dim,
                             uint32_t stride_units);
void     evn_model_set_table_ecc(uint32_t id, uint32_t ecc);
void     evn_model_dev_flip(unsigned long long byte_addr, uint32_t bit);

// ============================================================================
// ECC records and counters
// ============================================================================
uint8_t  evn_model_ecc_check_byte(unsigned long long data);
uint32_t evn_model_record_bursts(uint32_t dim, uint32_t ecc);
void     evn_model_ecc_encode(uint32_t dim, const svBitVecVal *plain, svBitVecVal *stored);
uint32_t evn_model_row_outcome(uint32_t id, uint32_t index);
void     evn_model_ecc_clear(void);
uint32_t evn_model_ecc_corrected(void);
uint32_t evn_model_ecc_uncorrected(void);

// ============================================================================
// Jobs
// ============================================================================
uint32_t evn_model_run_job(unsigned long long desc_addr, uint32_t ring_index);
uint32_t evn_model_halted(void);
uint16_t evn_model_vec(uint32_t bag, uint32_t elem);
uint32_t evn_model_cpl(uint32_t word);
uint32_t evn_model_out_bytes(void);

// ============================================================================
// Single bag
// ============================================================================
void     evn_model_bag_begin(uint32_t dim);
void     evn_model_bag_row(uint16_t weight, uint16_t scale, uint16_t bias,
                           const svBitVecVal *nibbles);
uint16_t evn_model_bag_result(uint32_t elem);

/* Exact fixed-point value, LSB 2^-48, rounded once to FP16 */
uint16_t evn_model_round_fixed(__int128 value);

#endif
