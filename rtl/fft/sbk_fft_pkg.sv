// =============================================================================
// sbk_fft_pkg.sv : FFT pipeline types and butterfly arithmetic
// =============================================================================

package sbk_fft_pkg;
  import sbk_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int SLOTS = 4;  // frames in flight
  localparam int SLOT_W = 2;
  localparam int BEAT_IDX_W = LOG2_N - 2;  // beat within a frame
  localparam int LANE_W = 2;
  localparam int LANES_W = LANES * 2 * MANT_W;  // one beat of data
  localparam int WIDE_W = 24;  // exact sums
  localparam int FLOP_MAX_BITS = 4096;  // larger delays use RAM

  // Twiddle table, one octant at the full-size angle step
  localparam int TWIDDLE_LOG2 = 15;
  localparam int TWIDDLE_W = 17;  // magnitude up to 65536
  localparam int OCTANT = 1 << (TWIDDLE_LOG2 - 3);
  localparam int OCTANT_ADDR_W = TWIDDLE_LOG2 - 2;
  localparam int OPERAND_W = MANT_W + 1;  // negated mantissa
  localparam int PRODUCT_W = OPERAND_W + TWIDDLE_W + 2;

  localparam logic signed [WIDE_W-1:0] WIDE_ONE = WIDE_W'(1);
  localparam logic signed [WIDE_W-1:0] WIDE_ZERO = WIDE_W'(0);
  localparam logic signed [MANT_W-1:0] MANT_MAX = {1'b0, {(MANT_W - 1) {1'b1}}};
  localparam logic signed [MANT_W-1:0] MANT_MIN = {1'b1, {(MANT_W - 1) {1'b0}}};

  // ===========================================================================
  // Types
  // ===========================================================================

  // Control that travels with every beat of the pipeline
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [SLOT_W-1:0] slot;
    logic              overflow;  // saturation seen on this beat
  } sbk_fft_beat_t;

  typedef sbk_cplx_t [LANES-1:0] sbk_fft_lanes_t;

  typedef struct packed {
    logic                     hit;
    logic signed [MANT_W-1:0] value;
  } sbk_fft_sat_t;

  typedef struct packed {
    sbk_cplx_t value;
    logic      hit;
  } sbk_fft_point_t;

  typedef struct packed {
    sbk_cplx_t plus;
    sbk_cplx_t minus;
    logic      hit;
  } sbk_fft_pair_t;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  function automatic sbk_fft_sat_t saturate(input logic signed [WIDE_W-1:0] value);
    sbk_fft_sat_t result;
    logic         high_ones;
    logic         high_zeros;
    high_ones  = &value[WIDE_W-1:MANT_W-1];
    high_zeros = ~|value[WIDE_W-1:MANT_W-1];
    result.hit = !(high_ones || high_zeros);
    if (!result.hit) begin
      result.value = value[MANT_W-1:0];
    end else if (value[WIDE_W-1]) begin
      result.value = MANT_MIN;
    end else begin
      result.value = MANT_MAX;
    end
    return result;
  endfunction

  // Butterfly output, halved with rounding when its schedule bit is set
  function automatic sbk_fft_sat_t scale_saturate(input logic signed [WIDE_W-1:0] value,
                                                  input logic scale);
    logic signed [WIDE_W-1:0] scaled;
    scaled = scale ? (value + WIDE_ONE) >>> 1 : value;
    return saturate(scaled);
  endfunction

  function automatic sbk_fft_pair_t radix2(input sbk_cplx_t a, input sbk_cplx_t b,
                                           input logic scale);
    sbk_fft_pair_t result;
    sbk_fft_sat_t  sum_re;
    sbk_fft_sat_t  sum_im;
    sbk_fft_sat_t  difference_re;
    sbk_fft_sat_t  difference_im;
    sum_re          = scale_saturate(WIDE_W'(a.re) + WIDE_W'(b.re), scale);
    sum_im          = scale_saturate(WIDE_W'(a.im) + WIDE_W'(b.im), scale);
    difference_re   = scale_saturate(WIDE_W'(a.re) - WIDE_W'(b.re), scale);
    difference_im   = scale_saturate(WIDE_W'(a.im) - WIDE_W'(b.im), scale);
    result.plus.re  = sum_re.value;
    result.plus.im  = sum_im.value;
    result.minus.re = difference_re.value;
    result.minus.im = difference_im.value;
    result.hit      = sum_re.hit || sum_im.hit || difference_re.hit || difference_im.hit;
    return result;
  endfunction

  // Multiply by -j (forward) or +j (inverse), the negated part saturating
  function automatic sbk_fft_point_t rotate(input sbk_cplx_t a, input logic inverse);
    sbk_fft_point_t result;
    sbk_fft_sat_t   negated;
    negated = saturate(WIDE_ZERO - WIDE_W'(inverse ? a.im : a.re));
    if (inverse) begin
      result.value.re = negated.value;
      result.value.im = a.re;
    end else begin
      result.value.re = a.im;
      result.value.im = negated.value;
    end
    result.hit = negated.hit;
    return result;
  endfunction

endpackage
