// =============================================================================
// sbk_model_dpi.cpp : DPI-C entry points of the transaction model
// =============================================================================
//
// The entry points keep scalar arguments only, so that both simulators import
// them without svdpi types. A testbench imports them as below.
//
//   void         sbk_model_init(int log2_n)                  clears all state
//   void         sbk_model_code_word(int set, int word, int unsigned data)
//   void         sbk_model_snapshot_clear()
//   void         sbk_model_snapshot_sample(int index, int code_byte)
//   void         sbk_model_desc_word(int index, int unsigned data)
//   int          sbk_model_run_job(int ctx, int job)         returns 0
//   int unsigned sbk_model_record_word(int index)
//   int          sbk_model_result_count(int bin)
//   int          sbk_model_result_phase(int bin, int i)      code phase n
//   int unsigned sbk_model_result_stat(int bin, int i)
//   int unsigned sbk_model_result_combination(int bin, int i)
//   int          sbk_model_bin_retried(int bin)
//   int unsigned sbk_model_noise_mean()
//
//   void         sbk_model_fft_in(int index, int re, int im) natural order
//   int          sbk_model_fft_run(int inverse, int sched)   overflow flag
//   int          sbk_model_fft_out_re(int index)             natural index k
//   int          sbk_model_fft_out_im(int index)
//
//   void         sbk_model_comb_setup(int mode, int k, int data_len, int pilot_len)
//   void         sbk_model_comb_chip(int pilot, int index, int bit)   bit 1 = -1
//   void         sbk_model_comb_operand(int plane, int exponent, int re, int im)
//   void         sbk_model_comb_eval()
//   int unsigned sbk_model_comb_stat()
//   int unsigned sbk_model_comb_combination()
//   int unsigned sbk_model_comb_hypotheses()
//   int unsigned sbk_model_comb_accesses()
//
//   void         sbk_model_full_begin(int k, int lags)       one bin, K of 1 or 2
//   void         sbk_model_full_lag(int n, int re, int im)   lag n of the next frame
//   void         sbk_model_full_frame(int exponent)          adds the frame, clears lags
//   int unsigned sbk_model_full_stat(int n)
//   int          sbk_model_full_exponent()                   running exponent X
//   int unsigned sbk_model_full_mantissa_hi(int n)           M[n] bits 35:32
//   int unsigned sbk_model_full_mantissa_lo(int n)           M[n] bits 31:0
//
// Code words follow the CODE_DATA layout, descriptor and record words the
// layouts of the interface specification. sbk_model_init must be called
// first, with log2_n of 15 (full size) or 12 (layout size).

#include "sbk_model.h"

namespace {

sbk::Model& model() {
  static sbk::Model instance;
  return instance;
}

}  // namespace

extern "C" {

// =============================================================================
// Job
// =============================================================================

void sbk_model_init(int log2_n) { model().init(log2_n); }

void sbk_model_code_word(int set, int word, unsigned int data) { model().code_word(set, word, data); }

void sbk_model_snapshot_clear() { model().snapshot_clear(); }

void sbk_model_snapshot_sample(int index, int code_byte) { model().snapshot_sample(index, code_byte); }

void sbk_model_desc_word(int index, unsigned int data) { model().desc_word(index, data); }

int sbk_model_run_job(int ctx, int job) { return model().run_job(ctx, job); }

unsigned int sbk_model_record_word(int index) { return model().record_word(index); }

int sbk_model_result_count(int bin) { return model().result_count(bin); }

int sbk_model_result_phase(int bin, int i) { return model().result_phase(bin, i); }

unsigned int sbk_model_result_stat(int bin, int i) { return model().result_stat(bin, i); }

unsigned int sbk_model_result_combination(int bin, int i) { return model().result_combination(bin, i); }

int sbk_model_bin_retried(int bin) { return model().bin_retried(bin); }

unsigned int sbk_model_noise_mean() { return model().noise_mean(); }

// =============================================================================
// FFT unit
// =============================================================================

void sbk_model_fft_in(int index, int re, int im) { model().fft_in(index, re, im); }

int sbk_model_fft_run(int inverse, int sched) {
  return model().fft_run(inverse, static_cast<unsigned int>(sched));
}

int sbk_model_fft_out_re(int index) { return model().fft_out_re(index); }

int sbk_model_fft_out_im(int index) { return model().fft_out_im(index); }

// =============================================================================
// Combiner unit
// =============================================================================

void sbk_model_comb_setup(int mode, int k, int data_len, int pilot_len) {
  model().comb_setup(mode, k, data_len, pilot_len);
}

void sbk_model_comb_chip(int pilot, int index, int bit) { model().comb_chip(pilot, index, bit); }

void sbk_model_comb_operand(int plane, int exponent, int re, int im) {
  model().comb_operand(plane, exponent, re, im);
}

void sbk_model_comb_eval() { model().comb_eval(); }

unsigned int sbk_model_comb_stat() { return model().comb_stat(); }

unsigned int sbk_model_comb_combination() { return model().comb_combination(); }

unsigned int sbk_model_comb_hypotheses() { return model().comb_hypotheses(); }

unsigned int sbk_model_comb_accesses() { return model().comb_accesses(); }

// =============================================================================
// Full-code-space sum
// =============================================================================

void sbk_model_full_begin(int k, int lags) { model().full_begin(k, lags); }

void sbk_model_full_lag(int n, int re, int im) { model().full_lag(n, re, im); }

void sbk_model_full_frame(int exponent) { model().full_frame(exponent); }

unsigned int sbk_model_full_stat(int n) { return model().full_stat(n); }

int sbk_model_full_exponent() { return model().full_exponent(); }

unsigned int sbk_model_full_mantissa_hi(int n) {
  return static_cast<unsigned int>(model().full_mantissa(n) >> 32);
}

unsigned int sbk_model_full_mantissa_lo(int n) {
  return static_cast<unsigned int>(model().full_mantissa(n) & 0xFFFFFFFFu);
}

}  // extern "C"
