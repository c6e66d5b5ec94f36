// ============================================================================
// azr_model.h : reference model entry points for the testbenches
// ============================================================================

#ifndef AZR_MODEL_H
#define AZR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Bit vectors follow the DPI layout: bit i of a vector is bit (i % 32) of
// word i / 32.
typedef uint32_t azr_vec_t;

// ----------------------------------------------------------------------------
// Sector level, mirrors azr_top
// ----------------------------------------------------------------------------

// Reset: configuration to reset values, equalizer history cleared, sequence
// numbers restart at 0, every held sector discarded.
void azr_m_reset(int small_build);

// An APB write that the block accepted (no PSLVERR).
void azr_m_apb_write(int addr, int data);

// One valid sample beat, adc holding 6P bits as on the adc_data port.
void azr_m_push_beat(int start, const azr_vec_t *adc);

// Sectors whose marker the model accepted since reset.
int azr_m_sectors(void);

// 1 when sector seq has received all 37,120 samples, 0 when it is still
// being received, -1 when it was truncated or is unknown.
int azr_m_sector_complete(int seq);

// Replays sector seq with the schedule carried by its status beat (GI,
// ITERS, RSN 1 to 4) and its schedule beat (SEGMASK in word 0), and writes
// the full expected status beat to status_exp. schedule_in may be null for
// a status-only frame, and then stands for a full last pass. Returns 0, or
// -1 when seq is unknown.
int azr_m_replay(int seq, const azr_vec_t *status_in, const azr_vec_t *schedule_in, azr_vec_t *status_exp);

// Expected schedule beat (beat 1) of the sector last replayed. SEGMASK is
// the reported one when the status allows a cut pass (RSN 3, no run after
// the last pass), and 0xFFFFFFFF otherwise. Bits above 31 are zero.
void azr_m_schedule_beat(azr_vec_t *beat);

// Expected beats of the sector last replayed: data beat b is 0..257
// (frame beat 2 + b) and LLR beat b is 0..2063 (frame beat 1 + b).
void azr_m_data_beat(int b, azr_vec_t *beat);
void azr_m_llr_beat(int b, azr_vec_t *beat);

// ----------------------------------------------------------------------------
// Encoder, for the channel model
// ----------------------------------------------------------------------------

// 32,992 user and metadata bits (one per byte, 0 or 1) to the 37,120-bit
// codeword: BCH parity at 32,992..33,023, LDPC parity from 33,024.
void azr_enc_sector(const uint8_t *info, uint8_t *codeword);

// ----------------------------------------------------------------------------
// Unit level, for the LDPC and window engine testbenches
// ----------------------------------------------------------------------------

// Equalized sector input of the detector, position k in 0..37119.
void azr_u_det_set(int k, int y, int erased, int la);

// Runs segment seg (0..31) with the configuration last written, as one job.
void azr_u_det_segment(int seg);

// Le_det of position k from the last segment run.
int azr_u_det_le(int k);

// Channel values of an LDPC run, position v in 0..37119.
void azr_u_ldpc_set_lambda(int v, int le_det);

// One run with iteration cap and NORM.
void azr_u_ldpc_run(int cap, int norm);

int azr_u_ldpc_iters(void);
int azr_u_ldpc_converged(void);
int azr_u_ldpc_le_ldpc(int v);
int azr_u_ldpc_hd(int v);

// BCH syndromes of the hard decisions of the last LDPC run.
int azr_u_bch_s1(void);
int azr_u_bch_s3(void);

#ifdef __cplusplus
}
#endif

#endif
