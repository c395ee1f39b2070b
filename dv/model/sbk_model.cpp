// =============================================================================
// sbk_model.cpp : fixed-point transaction model of the datapath
// =============================================================================

#include "sbk_model.h"

#include <algorithm>
#include <cmath>

namespace sbk {

// =============================================================================
// Helpers
// =============================================================================

int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

int popcount(uint32_t value) {
  int count = 0;
  for (; value != 0; value &= value - 1) ++count;
  return count;
}

uint32_t bitrev(uint32_t value, int bits) {
  uint32_t result = 0;
  for (int i = 0; i < bits; ++i) result |= ((value >> i) & 1u) << (bits - 1 - i);
  return result;
}

uint32_t to_float(uint64_t value, int exponent) {
  if (value == 0) return 0;
  const int length = bit_length(value);
  uint64_t mantissa;
  if (length >= 24) {
    mantissa = value >> (length - 24);
  } else {
    mantissa = value << (24 - length);
  }
  const int biased = exponent + length - 24 + 64;
  if (biased > 255) return 0xFFFFFFFFu;
  if (biased < 1) return 0;
  return (static_cast<uint32_t>(biased) << 24) | static_cast<uint32_t>(mantissa);
}

uint32_t sched_fwd_nominal(int log2_n) {
  uint32_t sched = 0;
  for (int s = 0; s < log2_n; s += 2) sched |= 1u << s;
  sched |= 1u << (log2_n - 1 - (log2_n % 2));
  return sched;
}

uint32_t sched_inv_nominal(int log2_n) {
  uint32_t sched = 0;
  for (int s = 0; s < log2_n; s += 2) sched |= 1u << s;
  return sched;
}

uint32_t sched_safe(int log2_n) { return (1u << log2_n) - 1; }

namespace {

int64_t round_away(double value) { return std::llround(value); }

int64_t saturate(int64_t value, bool& overflow) {
  if (value > kMantMax) {
    overflow = true;
    return kMantMax;
  }
  if (value < kMantMin) {
    overflow = true;
    return kMantMin;
  }
  return value;
}

int64_t scale(int64_t value, bool halve, bool& overflow) {
  if (halve) value = (value + 1) >> 1;
  return saturate(value, overflow);
}

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

}  // namespace

// =============================================================================
// FFT
// =============================================================================

void Fft::init(int log2_n) {
  log2_n_ = log2_n;
  const int n = 1 << log2_n;
  wr_.assign(n, 0);
  wi_.assign(n, 0);
  for (int t = 0; t < n; ++t) {
    const double angle = 2.0 * M_PI * t / n;
    wr_[t] = round_away(65536.0 * std::cos(angle));
    wi_[t] = round_away(65536.0 * std::sin(angle));
  }
}

bool Fft::run(std::vector<Cplx>& x, bool inverse, uint32_t sched) const {
  const int n = size();
  const int stages = log2_n_;
  bool overflow = false;

  auto butterfly = [&](int top, int bottom, int stage) {
    const bool halve = (sched >> stage) & 1u;
    const Cplx a = x[top];
    const Cplx b = x[bottom];
    x[top].re    = scale(a.re + b.re, halve, overflow);
    x[top].im    = scale(a.im + b.im, halve, overflow);
    x[bottom].re = scale(a.re - b.re, halve, overflow);
    x[bottom].im = scale(a.im - b.im, halve, overflow);
  };

  static const int kQuarterExp[4] = {0, 2, 1, 3};

  for (int q = 0; 2 * q + 1 < stages; ++q) {
    const int stage = 2 * q;
    const int m = n >> (2 * q);
    const int half = m / 2;
    const int quarter = m / 4;

    for (int g = 0; g < n; g += m) {
      // first stage
      for (int i = 0; i < half; ++i) butterfly(g + i, g + i + half, stage);

      // trivial rotation
      for (int i = 3 * quarter; i < m; ++i) {
        Cplx& v = x[g + i];
        const int64_t re = v.re;
        const int64_t im = v.im;
        if (inverse) {
          v.re = saturate(-im, overflow);
          v.im = re;
        } else {
          v.re = im;
          v.im = saturate(-re, overflow);
        }
      }

      // second stage
      for (int h = 0; h < m; h += half) {
        for (int i = 0; i < quarter; ++i) butterfly(g + h + i, g + h + i + quarter, stage + 1);
      }

      // twiddle
      if (m == 4) continue;
      for (int quad = 0; quad < 4; ++quad) {
        for (int k = 0; k < quarter; ++k) {
          const int t = static_cast<int>((static_cast<int64_t>(k) * kQuarterExp[quad] * (n / m)) % n);
          const int64_t w_re = wr_[t];
          const int64_t w_im = inverse ? wi_[t] : -wi_[t];
          Cplx& v = x[g + quad * quarter + k];
          const int64_t re = v.re * w_re - v.im * w_im;
          const int64_t im = v.re * w_im + v.im * w_re;
          v.re = saturate(round_shift(re, 16), overflow);
          v.im = saturate(round_shift(im, 16), overflow);
        }
      }
    }
  }

  // lone radix-2 stage
  if (stages % 2 == 1) {
    for (int g = 0; g < n; g += 2) butterfly(g, g + 1, stages - 1);
  }

  // positions to natural order
  std::vector<Cplx> natural(n);
  for (int p = 0; p < n; ++p) natural[bitrev(p, stages)] = x[p];
  x.swap(natural);
  return overflow;
}

// =============================================================================
// Combiner, one phase
// =============================================================================

std::vector<int> comb_planes(const CombConfig& config) {
  std::vector<int> planes;
  for (int k = 0; k < config.k; ++k) planes.push_back(k);
  if (config.mode == kModeDual) {
    for (int k = 0; k < config.k; ++k) planes.push_back(10 + k);
  }
  return planes;
}

CombResult comb_phase(const CombConfig& config,
                      const std::array<Cplx, kPlanes>& operand,
                      const std::array<int, kPlanes>& exponent) {
  const int k_blocks = config.k;
  const std::vector<int> planes = comb_planes(config);

  // alignment
  int top = exponent[planes.front()];
  for (int p : planes) top = std::max(top, exponent[p]);
  std::array<Cplx, kPlanes> aligned {};
  for (int p : planes) {
    const int shift = std::min(top - exponent[p], kShiftCap);
    aligned[p].re = round_shift(operand[p].re, shift);
    aligned[p].im = round_shift(operand[p].im, shift);
  }

  const int pilot_base = config.mode == kModeDual ? 10 : 0;
  const int np = config.pilot_len;
  const int nd = config.data_len;

  // ties keep the lowest hypothesis index
  CombResult result;
  bool first = true;
  uint32_t index = 0;
  auto offer = [&](const Cplx& sum, uint32_t combination) {
    const uint64_t power = static_cast<uint64_t>(sum.re * sum.re) +
                           static_cast<uint64_t>(sum.im * sum.im);
    const uint32_t stat = to_float(power, 2 * top);
    if (first || stat > result.stat) {
      result.stat = stat;
      result.combination = combination;
      first = false;
    }
    ++index;
  };

  // exhaustive sign patterns, R_0 fixed at +1
  if (config.mode == kModeExhaustive) {
    for (uint32_t h = 0; h < (1u << (k_blocks - 1)); ++h) {
      Cplx sum = aligned[0];
      for (int k = 1; k < k_blocks; ++k) {
        const int sign = ((h >> (k - 1)) & 1u) ? -1 : 1;
        sum.re += sign * aligned[k].re;
        sum.im += sign * aligned[k].im;
      }
      offer(sum, h);
    }
    result.hypotheses = index;
    result.accesses = k_blocks;
    return result;
  }

  // data sums on either side of the symbol boundary
  auto data_parts = [&](int d, Cplx& first_part, Cplx& second_part) {
    first_part = Cplx {};
    second_part = Cplx {};
    for (int k = 0; k < k_blocks; ++k) {
      if (d + k < nd) {
        const int chip = config.data_chip[d + k];
        first_part.re += chip * aligned[k].re;
        first_part.im += chip * aligned[k].im;
      } else {
        const int chip = config.data_chip[d + k - nd];
        second_part.re += chip * aligned[k].re;
        second_part.im += chip * aligned[k].im;
      }
    }
  };

  if (config.mode == kModeData) {
    for (int d = 0; d < nd; ++d) {
      Cplx first_part;
      Cplx second_part;
      data_parts(d, first_part, second_part);
      offer({first_part.re + second_part.re, first_part.im + second_part.im},
            static_cast<uint32_t>(d));
      if (d + k_blocks - 1 >= nd) {
        offer({first_part.re - second_part.re, first_part.im - second_part.im},
              static_cast<uint32_t>(d) | (1u << 17));
      }
    }
    result.hypotheses = index;
    result.accesses = nd * k_blocks;
    return result;
  }

  // pilot correlations and minorities
  uint32_t minority_sum = 0;
  std::vector<Cplx> pilot_sum(np);
  for (int q = 0; q < np; ++q) {
    int minus = 0;
    for (int k = 0; k < k_blocks; ++k) {
      const int chip = config.pilot_chip[(q + k) % np];
      if (chip < 0) ++minus;
      pilot_sum[q].re += chip * aligned[pilot_base + k].re;
      pilot_sum[q].im += chip * aligned[pilot_base + k].im;
    }
    minority_sum += std::min(minus, k_blocks - minus);
  }

  if (config.mode == kModePilot) {
    for (int q = 0; q < np; ++q) offer(pilot_sum[q], q);
    result.hypotheses = index;
    result.accesses = k_blocks + minority_sum;
    return result;
  }

  // dual mode
  for (int q = 0; q < np; ++q) {
    const int d = q % nd;
    Cplx first_part;
    Cplx second_part;
    data_parts(d, first_part, second_part);

    const bool crosses = d + k_blocks - 1 >= nd;
    const int pairs = crosses ? 4 : 2;
    static const int kSignA[4] = {1, -1, 1, -1};
    static const int kSignB[4] = {1, -1, -1, 1};
    for (int h = 0; h < pairs; ++h) {
      Cplx sum = pilot_sum[q];
      sum.re += kSignA[h] * first_part.re + kSignB[h] * second_part.re;
      sum.im += kSignA[h] * first_part.im + kSignB[h] * second_part.im;
      const uint32_t combination = static_cast<uint32_t>(q) |
                                   (kSignA[h] < 0 ? 1u << 16 : 0u) |
                                   (kSignB[h] < 0 ? 1u << 17 : 0u);
      offer(sum, combination);
    }
  }
  result.hypotheses = index;
  result.accesses = k_blocks + minority_sum + nd * k_blocks;
  return result;
}

// =============================================================================
// Full-code-space running sum
// =============================================================================

void FullSpaceSum::begin(int k, int lags) {
  k_ = k;
  exponent_ = 0;
  terms_ = 0;
  wide_ = false;
  holding_ = false;
  held_.clear();
  mantissa_.assign(lags, 0);
}

void FullSpaceSum::frame(const std::vector<Cplx>& lag, int exponent) {
  const int lags = static_cast<int>(mantissa_.size());
  std::vector<uint64_t> term(lags);

  if (k_ == 1) {
    for (int n = 0; n < lags; ++n) {
      term[n] = static_cast<uint64_t>(lag[n].re * lag[n].re) +
                static_cast<uint64_t>(lag[n].im * lag[n].im);
    }
    add(term, 2 * exponent, kFullGainK1);
    return;
  }

  // first block of a pair waits for the second
  if (!holding_) {
    held_.assign(lag.begin(), lag.begin() + lags);
    held_exponent_ = exponent;
    holding_ = true;
    return;
  }
  holding_ = false;

  const int top = std::max(held_exponent_, exponent);
  const int shift0 = std::min(top - held_exponent_, kShiftCap);
  const int shift1 = std::min(top - exponent, kShiftCap);
  for (int n = 0; n < lags; ++n) {
    const int64_t a0_re = round_shift(held_[n].re, shift0);
    const int64_t a0_im = round_shift(held_[n].im, shift0);
    const int64_t a1_re = round_shift(lag[n].re, shift1);
    const int64_t a1_im = round_shift(lag[n].im, shift1);
    const int64_t sum_re = a0_re + a1_re;
    const int64_t sum_im = a0_im + a1_im;
    const int64_t diff_re = a0_re - a1_re;
    const int64_t diff_im = a0_im - a1_im;
    const uint64_t plus = static_cast<uint64_t>(sum_re * sum_re + sum_im * sum_im);
    const uint64_t minus = static_cast<uint64_t>(diff_re * diff_re + diff_im * diff_im);
    term[n] = std::max(plus, minus);
  }
  add(term, 2 * top, kFullGainK2);
}

void FullSpaceSum::add(const std::vector<uint64_t>& term, int term_exponent, int gain) {
  const int next = terms_ == 0 ? term_exponent + gain : std::max(exponent_, term_exponent + gain);
  const int rescale = terms_ == 0 ? 0 : next - exponent_;
  const int narrow = next - term_exponent;
  for (size_t n = 0; n < mantissa_.size(); ++n) {
    uint64_t value = mantissa_[n];
    if (rescale >= kFullMantissaBits) {
      value = 0;
    } else if (rescale > 0) {
      value = (value + (uint64_t(1) << (rescale - 1))) >> rescale;
    }
    // A term below 2^38 rounds to zero past a shift of 38, and C++ leaves
    // shifts of 64 or more undefined.
    if (narrow < 40) value += (term[n] + (uint64_t(1) << (narrow - 1))) >> narrow;
    if (value >> kFullMantissaBits) wide_ = true;
    mantissa_[n] = value;
  }
  exponent_ = next;
  ++terms_;
}

uint32_t FullSpaceSum::stat(int n) const { return to_float(mantissa_[n], exponent_); }

// =============================================================================
// Model state
// =============================================================================

void Model::init(int log2_n) {
  fft_.init(log2_n);
  for (auto& set : code_) set.fill(0);
  snapshot_.assign(kSnapshotSamples, 0);
  desc_.fill(0);
  record_.fill(0);
  results_.clear();
  retried_.clear();
  peaks_.clear();
  noise_mean_ = 0;
  fft_in_.assign(fft_.size(), Cplx {});
  fft_out_.assign(fft_.size(), Cplx {});
  comb_config_ = CombConfig {};
  comb_operand_.fill(Cplx {});
  comb_exponent_.fill(0);
  comb_result_ = CombResult {};
  full_sum_.begin(1, 0);
  full_frame_.clear();
}

void Model::code_word(int set, int word, uint32_t data) {
  if (set < 0 || set >= kCodeSets || word < 0 || word >= kCodeWords) return;
  code_[set][word] = data;
}

void Model::snapshot_clear() { std::fill(snapshot_.begin(), snapshot_.end(), 0); }

void Model::snapshot_sample(int index, int code_byte) {
  if (index < 0 || index >= kSnapshotSamples) return;
  snapshot_[index] = static_cast<uint8_t>(code_byte);
}

void Model::desc_word(int index, uint32_t data) {
  if (index < 0 || index >= kDescWords) return;
  desc_[index] = data;
}

int Model::primary_chip(int set, int index) const {
  const uint32_t bit = (code_[set][index / 32] >> (index % 32)) & 1u;
  return bit ? -1 : 1;
}

int Model::secondary_chip(int set, int index) const {
  const uint32_t bit = (code_[set][320 + index / 32] >> (index % 32)) & 1u;
  return bit ? -1 : 1;
}

int Model::secondary_len(int set) const { return code_[set][324] & 0x7F; }

int Model::sample_component(uint32_t index, bool quadrature) const {
  const uint8_t byte = index < snapshot_.size() ? snapshot_[index] : 0;
  const int code = quadrature ? (byte >> 4) : (byte & 0xF);
  return 2 * code - 15;
}

Descriptor Model::descriptor() const {
  const int np = fft_.size() / 2;
  Descriptor desc;
  desc.mode      = desc_[0] & 0x7;
  desc.channel   = (desc_[0] >> 3) & 1;
  desc.k         = (desc_[0] >> 4) & 0x1F;
  desc.log2_w    = (desc_[0] >> 9) & 0xF;
  desc.bin_count = (desc_[0] >> 16) & 0xFF;
  desc.blocks    = (desc_[0] >> 24) & 0x1F;
  desc.both      = ((desc_[0] >> 29) & 1) != 0;
  desc.data_set  = desc_[1] & 0xF;
  desc.pilot_set = (desc_[1] >> 4) & 0xF;
  desc.noise_set = (desc_[1] >> 8) & 0xF;
  desc.w0        = static_cast<int>(desc_[2] & 0x3FFF) % np;
  desc.f0        = desc_[3];
  desc.df        = desc_[4];
  desc.r0        = desc_[5];
  desc.dr        = desc_[6];
  desc.start     = desc_[7] & 0xFFFFF;
  desc.threshold = desc_[9] & 0xFFFF;
  return desc;
}

// =============================================================================
// Resampler, NCO and blocks
// =============================================================================

std::vector<Cplx> Model::wipe_bin(const Descriptor& desc, int bin, int blocks) const {
  const int np = fft_.size() / 2;
  const uint32_t rate = desc.r0 + static_cast<uint32_t>(bin) * desc.dr;
  const uint32_t carrier = desc.f0 + static_cast<uint32_t>(bin) * desc.df;
  const int count = (blocks + 1) * np;

  static int cos_table[256];
  static int sin_table[256];
  static bool table_ready = false;
  if (!table_ready) {
    for (int a = 0; a < 256; ++a) {
      cos_table[a] = static_cast<int>(round_away(127.0 * std::cos(2.0 * M_PI * a / 256.0)));
      sin_table[a] = static_cast<int>(round_away(127.0 * std::sin(2.0 * M_PI * a / 256.0)));
    }
    table_ready = true;
  }

  std::vector<Cplx> z(count);
  for (int j = 0; j < count; ++j) {
    const uint64_t position = (static_cast<uint64_t>(desc.start) << 30) +
                              static_cast<uint64_t>(j) * rate;
    const uint32_t m = static_cast<uint32_t>(position >> 30);
    const int64_t u = static_cast<int64_t>((position >> 18) & 0xFFF);

    // Catmull-Rom Horner steps
    int64_t y[2];
    for (int c = 0; c < 2; ++c) {
      const bool quad = c == 1;
      const int64_t xm1 = sample_component(m - 1, quad);
      const int64_t x0  = sample_component(m, quad);
      const int64_t x1  = sample_component(m + 1, quad);
      const int64_t x2  = sample_component(m + 2, quad);
      const int64_t a0 = 2 * x0;
      const int64_t a1 = x1 - xm1;
      const int64_t a2 = 2 * xm1 - 5 * x0 + 4 * x1 - x2;
      const int64_t a3 = 3 * x0 - xm1 - 3 * x1 + x2;
      const int64_t h3 = a3 * u;
      const int64_t v2 = (h3 >> 4) + a2 * 256;
      const int64_t h2 = v2 * u;
      const int64_t v1 = (h2 >> 12) + a1 * 256;
      const int64_t h1 = v1 * u;
      const int64_t v0 = (h1 >> 12) + a0 * 256;
      y[c] = (v0 + 16) >> 5;
    }

    // carrier removal
    const uint32_t phase = static_cast<uint32_t>(static_cast<uint64_t>(j) * carrier);
    const int a = phase >> 24;
    z[j].re = y[0] * cos_table[a] + y[1] * sin_table[a];
    z[j].im = y[1] * cos_table[a] - y[0] * sin_table[a];
  }
  return z;
}

Spectrum Model::forward(const std::vector<Cplx>& samples, int offset, uint32_t sched) const {
  const int n = fft_.size();
  Spectrum spectrum;
  spectrum.value.assign(samples.begin() + offset, samples.begin() + offset + n);
  spectrum.overflow = fft_.run(spectrum.value, false, sched);
  spectrum.exponent = popcount(sched);
  uint32_t maximum = 0;
  for (const Cplx& v : spectrum.value) {
    maximum = std::max<uint32_t>(maximum, static_cast<uint32_t>(std::llabs(v.re)));
    maximum = std::max<uint32_t>(maximum, static_cast<uint32_t>(std::llabs(v.im)));
  }
  spectrum.maximum = maximum;
  return spectrum;
}

Spectrum Model::replica(int set) const {
  const int n = fft_.size();
  const int np = n / 2;
  std::vector<Cplx> frame(n);
  for (int i = 0; i < np; ++i) {
    const int chip = static_cast<int>((static_cast<int64_t>(i) * kPrimaryChips) / np);
    frame[i].re = primary_chip(set, chip) * kReplicaAmpl;
  }
  return forward(frame, 0, sched_safe(fft_.log2_n()));
}

Spectrum Model::inverse(const Spectrum& signal, const Spectrum& code, bool pilot,
                        uint32_t sched) const {
  const int n = fft_.size();
  const int shift = std::max(0, bit_length(signal.maximum) + bit_length(code.maximum) + 1 - 16);

  Spectrum result;
  result.value.resize(n);
  for (int k = 0; k < n; ++k) {
    const Cplx& x = signal.value[k];
    const Cplx& c = code.value[k];
    int64_t re = x.re * c.re + x.im * c.im;
    int64_t im = x.im * c.re - x.re * c.im;
    if (pilot) {
      const int64_t rotated = re;
      re = im;
      im = -rotated;
    }
    result.value[k].re = round_shift(re, shift);
    result.value[k].im = round_shift(im, shift);
  }
  result.overflow = fft_.run(result.value, true, sched);
  result.exponent = signal.exponent + code.exponent + shift + popcount(sched);
  return result;
}

// =============================================================================
// Noise pass
// =============================================================================

bool Model::noise_pass(const Descriptor& desc, bool safe, uint32_t& mean) const {
  const int log2_n = fft_.log2_n();
  const int np = fft_.size() / 2;
  const uint32_t fwd_sched = safe ? sched_safe(log2_n) : sched_fwd_nominal(log2_n);
  const uint32_t inv_sched = safe ? sched_safe(log2_n) : sched_inv_nominal(log2_n);

  const Spectrum code = replica(desc.noise_set);
  const std::vector<Cplx> z = wipe_bin(desc, 0, 1);
  const Spectrum signal = forward(z, 0, fwd_sched);
  const Spectrum lags = inverse(signal, code, false, inv_sched);

  uint64_t sum = 0;
  for (int n = 0; n < np; ++n) {
    const Cplx& r = lags.value[n];
    sum += static_cast<uint64_t>(r.re * r.re) + static_cast<uint64_t>(r.im * r.im);
  }
  mean = to_float(sum, 2 * lags.exponent - (log2_n - 1));
  return signal.overflow || lags.overflow;
}

// =============================================================================
// One Doppler bin
// =============================================================================

int job_channels(const Descriptor& desc) {
  switch (desc.mode) {
    case kModeDual:
      return 3;
    case kModePilot:
      return 2;
    case kModeData:
      return 1;
    case kModeFull:
      if (desc.both && desc.k == 1) return 3;
      return desc.channel ? 2 : 1;
    default:
      return desc.channel ? 2 : 1;
  }
}

CombConfig Model::comb_config(const Descriptor& desc) const {
  CombConfig config;
  config.mode = desc.mode;
  config.k = desc.k;
  config.data_len = std::max(1, secondary_len(desc.data_set));
  config.pilot_len = std::max(1, secondary_len(desc.pilot_set));
  for (int i = 0; i < kSecondaryMax; ++i) {
    config.data_chip[i] = secondary_chip(desc.data_set, i);
    config.pilot_chip[i] = secondary_chip(desc.pilot_set, i);
  }
  return config;
}

bool Model::run_bin(const Descriptor& desc, int bin, bool safe,
                    const Spectrum& data_code, const Spectrum& pilot_code,
                    std::vector<PhaseResult>& results, uint32_t& hypotheses,
                    uint32_t& accesses) const {
  const int log2_n = fft_.log2_n();
  const int n = fft_.size();
  const int np = n / 2;
  const int window = 1 << desc.log2_w;
  const bool dual = desc.mode == kModeDual;
  const bool pilot_only = job_channels(desc) == 2;
  const uint32_t fwd_sched = safe ? sched_safe(log2_n) : sched_fwd_nominal(log2_n);
  const uint32_t inv_sched = safe ? sched_safe(log2_n) : sched_inv_nominal(log2_n);

  // transforms
  const std::vector<Cplx> z = wipe_bin(desc, bin, desc.k);
  std::vector<Spectrum> plane(kPlanes);
  bool overflow = false;
  for (int k = 0; k < desc.k; ++k) {
    const Spectrum signal = forward(z, k * np, fwd_sched);
    overflow |= signal.overflow;
    if (dual) {
      plane[k] = inverse(signal, data_code, false, inv_sched);
      plane[10 + k] = inverse(signal, pilot_code, true, inv_sched);
      overflow |= plane[k].overflow || plane[10 + k].overflow;
    } else if (pilot_only) {
      plane[k] = inverse(signal, pilot_code, true, inv_sched);
      overflow |= plane[k].overflow;
    } else {
      plane[k] = inverse(signal, data_code, false, inv_sched);
      overflow |= plane[k].overflow;
    }
  }

  // combiner configuration
  const CombConfig config = comb_config(desc);
  const std::vector<int> used = comb_planes(config);
  std::array<int, kPlanes> exponent {};
  for (int p : used) exponent[p] = plane[p].exponent;

  // phases in FFT output order
  results.clear();
  hypotheses = 0;
  accesses = 0;
  for (int position = 0; position < n; ++position) {
    const int lag = static_cast<int>(bitrev(position, log2_n));
    if (lag >= np) continue;
    const int index = ((lag - desc.w0) % np + np) % np;
    if (index >= window) continue;
    std::array<Cplx, kPlanes> operand {};
    for (int p : used) operand[p] = plane[p].value[lag];
    const CombResult phase = comb_phase(config, operand, exponent);
    results.push_back({lag, phase.stat, phase.combination});
    hypotheses += phase.hypotheses;
    accesses += phase.accesses;
  }
  return overflow;
}

// =============================================================================
// One full-code-space bin
// =============================================================================

bool Model::run_full_bin(const Descriptor& desc, int bin, bool safe,
                         const Spectrum& data_code, const Spectrum& pilot_code,
                         std::vector<PhaseResult>& results, uint32_t& hypotheses,
                         uint32_t& accesses) const {
  const int log2_n = fft_.log2_n();
  const int n = fft_.size();
  const int np = n / 2;
  const int channels = job_channels(desc);
  const uint32_t fwd_sched = safe ? sched_safe(log2_n) : sched_fwd_nominal(log2_n);
  const uint32_t inv_sched = safe ? sched_safe(log2_n) : sched_inv_nominal(log2_n);

  // frames in block order, data before pilot
  const std::vector<Cplx> z = wipe_bin(desc, bin, desc.blocks);
  FullSpaceSum sum;
  sum.begin(desc.k, np);
  bool overflow = false;
  for (int b = 0; b < desc.blocks; ++b) {
    const Spectrum signal = forward(z, b * np, fwd_sched);
    overflow |= signal.overflow;
    for (int channel = 0; channel < 2; ++channel) {
      if (!((channels >> channel) & 1)) continue;
      const bool pilot = channel == 1;
      const Spectrum lags = inverse(signal, pilot ? pilot_code : data_code, pilot, inv_sched);
      overflow |= lags.overflow;
      sum.frame(lags.value, lags.exponent);
    }
  }

  // every lag, window index equal to the lag
  results.clear();
  for (int position = 0; position < n; ++position) {
    const int lag = static_cast<int>(bitrev(position, log2_n));
    if (lag >= np) continue;
    results.push_back({lag, sum.stat(lag), 0});
  }
  const uint32_t per_phase_hypotheses = desc.k == 2 ? desc.blocks / 2 : desc.blocks;
  const uint32_t per_phase_accesses = desc.blocks * (channels == 3 ? 2 : 1);
  hypotheses = per_phase_hypotheses * static_cast<uint32_t>(np);
  accesses = per_phase_accesses * static_cast<uint32_t>(np);
  return overflow;
}

// =============================================================================
// Peak list
// =============================================================================

void Model::insert_peak(const Peak& candidate) {
  const int np = fft_.size() / 2;
  auto neighbor = [&](const Peak& entry) {
    const int distance = std::abs(entry.phase - candidate.phase);
    const int circular = std::min(distance, np - distance);
    return std::abs(entry.bin - candidate.bin) <= 1 && circular <= 2;
  };

  for (const Peak& entry : peaks_) {
    if (neighbor(entry) && entry.stat >= candidate.stat) return;
  }
  peaks_.erase(std::remove_if(peaks_.begin(), peaks_.end(), neighbor), peaks_.end());

  auto place = peaks_.begin();
  while (place != peaks_.end() && place->stat >= candidate.stat) ++place;
  peaks_.insert(place, candidate);
  if (static_cast<int>(peaks_.size()) > kPeaks) peaks_.resize(kPeaks);
}

// =============================================================================
// Job
// =============================================================================

int Model::run_job(int ctx, int job) {
  const Descriptor desc = descriptor();
  const bool full = desc.mode == kModeFull;
  const int channels = job_channels(desc);
  int retries = 0;

  results_.assign(desc.bin_count, {});
  retried_.assign(desc.bin_count, 0);
  peaks_.clear();

  // noise pass and threshold
  uint32_t mean = 0;
  if (noise_pass(desc, false, mean)) {
    ++retries;
    noise_pass(desc, true, mean);
  }
  noise_mean_ = mean;

  uint32_t threshold = 0;
  if (mean != 0 && desc.threshold != 0) {
    const int mean_exp = mean >> 24;
    const uint64_t mean_mant = mean & 0xFFFFFF;
    threshold = to_float(mean_mant * desc.threshold, mean_exp - 64 - 4);
  }

  // replicas
  Spectrum data_code;
  Spectrum pilot_code;
  if (channels & 1) data_code = replica(desc.data_set);
  if (channels & 2) pilot_code = replica(desc.pilot_set);

  // bins in index order
  uint32_t hypotheses = 0;
  uint32_t accesses = 0;
  uint32_t above = 0;
  for (int bin = 0; bin < desc.bin_count; ++bin) {
    std::vector<PhaseResult> results;
    uint32_t bin_hypotheses = 0;
    uint32_t bin_accesses = 0;
    auto run = [&](bool safe) {
      if (full) {
        return run_full_bin(desc, bin, safe, data_code, pilot_code, results, bin_hypotheses,
                            bin_accesses);
      }
      return run_bin(desc, bin, safe, data_code, pilot_code, results, bin_hypotheses,
                     bin_accesses);
    };
    if (run(false)) {
      ++retries;
      retried_[bin] = 1;
      run(true);
    }

    hypotheses += bin_hypotheses;
    accesses += bin_accesses;
    for (const PhaseResult& result : results) {
      if (result.stat > threshold) ++above;
      insert_peak({result.stat, bin, result.phase, result.combination});
    }
    results_[bin] = results;
  }

  // record
  record_.fill(0);
  record_[0] = (static_cast<uint32_t>(ctx) & 0x3) |
               ((static_cast<uint32_t>(job) & 0xFF) << 8) |
               (0u << 16) |
               ((static_cast<uint32_t>(peaks_.size()) & 0xF) << 20) |
               ((static_cast<uint32_t>(retries) & 0xFF) << 24);
  record_[1] = static_cast<uint32_t>(desc.bin_count) & 0xFF;
  record_[2] = mean;
  record_[3] = threshold;
  record_[4] = above;
  record_[5] = hypotheses;
  record_[6] = accesses;
  for (size_t p = 0; p < peaks_.size(); ++p) {
    record_[8 + 3 * p] = peaks_[p].stat;
    record_[9 + 3 * p] = (static_cast<uint32_t>(peaks_[p].phase) & 0x3FFF) |
                         ((static_cast<uint32_t>(peaks_[p].bin) & 0xFF) << 16);
    record_[10 + 3 * p] = peaks_[p].combination;
  }
  return 0;
}

uint32_t Model::record_word(int index) const {
  if (index < 0 || index >= kRecordWords) return 0;
  return record_[index];
}

int Model::result_count(int bin) const {
  if (bin < 0 || bin >= static_cast<int>(results_.size())) return 0;
  return static_cast<int>(results_[bin].size());
}

int Model::result_phase(int bin, int i) const {
  if (i < 0 || i >= result_count(bin)) return -1;
  return results_[bin][i].phase;
}

uint32_t Model::result_stat(int bin, int i) const {
  if (i < 0 || i >= result_count(bin)) return 0;
  return results_[bin][i].stat;
}

uint32_t Model::result_combination(int bin, int i) const {
  if (i < 0 || i >= result_count(bin)) return 0;
  return results_[bin][i].combination;
}

int Model::bin_retried(int bin) const {
  if (bin < 0 || bin >= static_cast<int>(retried_.size())) return 0;
  return retried_[bin];
}

// =============================================================================
// FFT unit
// =============================================================================

void Model::fft_in(int index, int re, int im) {
  if (index < 0 || index >= static_cast<int>(fft_in_.size())) return;
  fft_in_[index].re = re;
  fft_in_[index].im = im;
}

int Model::fft_run(int inverse, uint32_t sched) {
  fft_out_ = fft_in_;
  return fft_.run(fft_out_, inverse != 0, sched) ? 1 : 0;
}

int Model::fft_out_re(int index) const {
  if (index < 0 || index >= static_cast<int>(fft_out_.size())) return 0;
  return static_cast<int>(fft_out_[index].re);
}

int Model::fft_out_im(int index) const {
  if (index < 0 || index >= static_cast<int>(fft_out_.size())) return 0;
  return static_cast<int>(fft_out_[index].im);
}

// =============================================================================
// Combiner unit
// =============================================================================

void Model::comb_setup(int mode, int k, int data_len, int pilot_len) {
  comb_config_ = CombConfig {};
  comb_config_.mode = mode;
  comb_config_.k = std::clamp(k, 1, 20);
  comb_config_.data_len = std::clamp(data_len, 1, kSecondaryMax);
  comb_config_.pilot_len = std::clamp(pilot_len, 1, kSecondaryMax);
  comb_config_.data_chip.fill(1);
  comb_config_.pilot_chip.fill(1);
  comb_operand_.fill(Cplx {});
  comb_exponent_.fill(0);
  comb_result_ = CombResult {};
}

void Model::comb_chip(int pilot, int index, int bit) {
  if (index < 0 || index >= kSecondaryMax) return;
  auto& chips = pilot ? comb_config_.pilot_chip : comb_config_.data_chip;
  chips[index] = bit ? -1 : 1;
}

void Model::comb_operand(int plane, int exponent, int re, int im) {
  if (plane < 0 || plane >= kPlanes) return;
  comb_operand_[plane].re = re;
  comb_operand_[plane].im = im;
  comb_exponent_[plane] = exponent;
}

void Model::comb_eval() { comb_result_ = comb_phase(comb_config_, comb_operand_, comb_exponent_); }

// =============================================================================
// Full-code-space sum
// =============================================================================

void Model::full_begin(int k, int lags) {
  lags = std::clamp(lags, 1, fft_.size() / 2);
  full_sum_.begin(std::clamp(k, 1, 2), lags);
  full_frame_.assign(lags, Cplx {});
}

void Model::full_lag(int n, int re, int im) {
  if (n < 0 || n >= static_cast<int>(full_frame_.size())) return;
  full_frame_[n].re = re;
  full_frame_[n].im = im;
}

void Model::full_frame(int exponent) {
  full_sum_.frame(full_frame_, exponent);
  std::fill(full_frame_.begin(), full_frame_.end(), Cplx {});
}

uint32_t Model::full_stat(int n) const {
  if (n < 0 || n >= static_cast<int>(full_frame_.size())) return 0;
  return full_sum_.stat(n);
}

uint64_t Model::full_mantissa(int n) const {
  if (n < 0 || n >= static_cast<int>(full_frame_.size())) return 0;
  return full_sum_.mantissa(n);
}

}  // namespace sbk
