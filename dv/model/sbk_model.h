// =============================================================================
// sbk_model.h : Springbok-ACQ fixed-point transaction model
// =============================================================================

#ifndef SBK_MODEL_H
#define SBK_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace sbk {

// =============================================================================
// Constants
// =============================================================================

constexpr int kMantMax         = 131071;
constexpr int kMantMin         = -131072;
constexpr int kPrimaryChips    = 10230;
constexpr int kSecondaryMax    = 100;
constexpr int kCodeSets        = 16;
constexpr int kCodeWords       = 325;
constexpr int kPlanes          = 20;
constexpr int kPeaks           = 8;
constexpr int kRecordWords     = 32;
constexpr int kDescWords       = 16;
constexpr int kSnapshotSamples = 1 << 20;
constexpr int kReplicaAmpl     = 65536;

enum Mode {
  kModeDual       = 0,
  kModePilot      = 1,
  kModeData       = 2,
  kModeExhaustive = 3,
  kModeFull       = 4
};

constexpr int     kFullMantissaBits = 36;
constexpr int     kFullGainK1       = 5;
constexpr int     kFullGainK2       = 7;
constexpr int     kShiftCap         = 19;

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// =============================================================================
// Helpers
// =============================================================================

int      bit_length(uint64_t value);
int      popcount(uint32_t value);
uint32_t bitrev(uint32_t value, int bits);
uint32_t to_float(uint64_t value, int exponent);
uint32_t sched_fwd_nominal(int log2_n);
uint32_t sched_inv_nominal(int log2_n);
uint32_t sched_safe(int log2_n);

// =============================================================================
// FFT
// =============================================================================

class Fft {
 public:
  void init(int log2_n);

  // Transforms x in place, natural order in and natural order out.
  // Returns the overflow flag.
  bool run(std::vector<Cplx>& x, bool inverse, uint32_t sched) const;

  int log2_n() const { return log2_n_; }
  int size() const { return 1 << log2_n_; }

 private:
  int                  log2_n_ = 0;
  std::vector<int64_t> wr_;
  std::vector<int64_t> wi_;
};

// =============================================================================
// Combiner, one phase
// =============================================================================

struct CombConfig {
  int                             mode      = kModeDual;
  int                             k         = 1;
  int                             data_len  = 1;
  int                             pilot_len = 1;
  std::array<int, kSecondaryMax>  data_chip {};   // +1 or -1
  std::array<int, kSecondaryMax>  pilot_chip {};
};

struct CombResult {
  uint32_t stat        = 0;
  uint32_t combination = 0;
  uint32_t hypotheses  = 0;
  uint32_t accesses    = 0;
};

// Operands are plane values with their plane exponents. Only the planes that
// the mode uses are read.
CombResult comb_phase(const CombConfig& config,
                      const std::array<Cplx, kPlanes>& operand,
                      const std::array<int, kPlanes>& exponent);

std::vector<int> comb_planes(const CombConfig& config);

// =============================================================================
// Full-code-space running sum
// =============================================================================

// One bin's non-coherent sum over every lag, a 36-bit mantissa per lag and
// one running exponent. With K = 2 the first frame of a block pair is held
// until the second arrives.
class FullSpaceSum {
 public:
  void begin(int k, int lags);
  void frame(const std::vector<Cplx>& lag, int exponent);

  uint32_t stat(int n) const;
  uint64_t mantissa(int n) const { return mantissa_[n]; }
  int      exponent() const { return exponent_; }
  int      terms() const { return terms_; }
  bool     wide() const { return wide_; }

 private:
  void add(const std::vector<uint64_t>& term, int term_exponent, int gain);

  int                   k_        = 1;
  int                   exponent_ = 0;
  int                   terms_    = 0;
  bool                  wide_     = false;   // a mantissa reached 2^36
  bool                  holding_  = false;
  int                   held_exponent_ = 0;
  std::vector<Cplx>     held_;
  std::vector<uint64_t> mantissa_;
};

// =============================================================================
// Job model
// =============================================================================

struct PhaseResult {
  int      phase       = 0;   // code phase n
  uint32_t stat        = 0;
  uint32_t combination = 0;
};

struct Peak {
  uint32_t stat        = 0;
  int      bin         = 0;
  int      phase       = 0;
  uint32_t combination = 0;
};

struct Descriptor {
  int      mode       = 0;
  int      channel    = 0;
  int      k          = 1;
  int      log2_w     = 6;
  int      bin_count  = 1;
  int      blocks     = 1;
  bool     both       = false;
  int      data_set   = 0;
  int      pilot_set  = 0;
  int      noise_set  = 0;
  int      w0         = 0;
  uint32_t f0         = 0;
  uint32_t df         = 0;
  uint32_t r0         = 0;
  uint32_t dr         = 0;
  uint32_t start      = 0;
  uint32_t threshold  = 0;
};

struct Spectrum {
  std::vector<Cplx> value;
  int               exponent = 0;
  uint32_t          maximum  = 0;
  bool              overflow = false;
};

class Model {
 public:
  void init(int log2_n);

  void code_word(int set, int word, uint32_t data);
  void snapshot_clear();
  void snapshot_sample(int index, int code_byte);
  void desc_word(int index, uint32_t data);
  int  run_job(int ctx, int job);

  uint32_t record_word(int index) const;
  int      result_count(int bin) const;
  int      result_phase(int bin, int i) const;
  uint32_t result_stat(int bin, int i) const;
  uint32_t result_combination(int bin, int i) const;
  int      bin_retried(int bin) const;
  uint32_t noise_mean() const { return noise_mean_; }

  // FFT unit
  void fft_in(int index, int re, int im);
  int  fft_run(int inverse, uint32_t sched);
  int  fft_out_re(int index) const;
  int  fft_out_im(int index) const;

  // combiner unit
  void     comb_setup(int mode, int k, int data_len, int pilot_len);
  void     comb_chip(int pilot, int index, int bit);
  void     comb_operand(int plane, int exponent, int re, int im);
  void     comb_eval();
  uint32_t comb_stat() const { return comb_result_.stat; }
  uint32_t comb_combination() const { return comb_result_.combination; }
  uint32_t comb_hypotheses() const { return comb_result_.hypotheses; }
  uint32_t comb_accesses() const { return comb_result_.accesses; }

  // full-code-space sum
  void     full_begin(int k, int lags);
  void     full_lag(int n, int re, int im);
  void     full_frame(int exponent);
  uint32_t full_stat(int n) const;
  uint64_t full_mantissa(int n) const;
  int      full_exponent() const { return full_sum_.exponent(); }

  // job pieces, public for the command-line driver
  Descriptor descriptor() const;
  int        log2_n() const { return fft_.log2_n(); }

 private:
  int  primary_chip(int set, int index) const;
  int  secondary_chip(int set, int index) const;
  int  secondary_len(int set) const;
  int  sample_component(uint32_t index, bool quadrature) const;

  std::vector<Cplx> wipe_bin(const Descriptor& desc, int bin, int blocks) const;
  Spectrum forward(const std::vector<Cplx>& samples, int offset, uint32_t sched) const;
  Spectrum replica(int set) const;
  Spectrum inverse(const Spectrum& signal, const Spectrum& code, bool pilot,
                   uint32_t sched) const;

  bool noise_pass(const Descriptor& desc, bool safe, uint32_t& mean) const;
  bool run_bin(const Descriptor& desc, int bin, bool safe,
               const Spectrum& data_code, const Spectrum& pilot_code,
               std::vector<PhaseResult>& results, uint32_t& hypotheses,
               uint32_t& accesses) const;
  bool run_full_bin(const Descriptor& desc, int bin, bool safe,
                    const Spectrum& data_code, const Spectrum& pilot_code,
                    std::vector<PhaseResult>& results, uint32_t& hypotheses,
                    uint32_t& accesses) const;
  CombConfig comb_config(const Descriptor& desc) const;
  void insert_peak(const Peak& candidate);

  Fft fft_;

  std::array<std::array<uint32_t, kCodeWords>, kCodeSets> code_ {};
  std::vector<uint8_t>               snapshot_;
  std::array<uint32_t, kDescWords>   desc_ {};
  std::array<uint32_t, kRecordWords> record_ {};

  std::vector<std::vector<PhaseResult>> results_;
  std::vector<int>                      retried_;
  std::vector<Peak>                     peaks_;
  uint32_t                              noise_mean_ = 0;

  std::vector<Cplx> fft_in_;
  std::vector<Cplx> fft_out_;

  CombConfig                comb_config_;
  std::array<Cplx, kPlanes> comb_operand_ {};
  std::array<int, kPlanes>  comb_exponent_ {};
  CombResult                comb_result_;

  FullSpaceSum              full_sum_;
  std::vector<Cplx>         full_frame_;
};

// Channels of a job: bit 0 the data channel, bit 1 the pilot channel
int job_channels(const Descriptor& desc);

}  // namespace sbk

#endif
