// =============================================================================
// sbk_fft_twiddle.sv : twiddle multiply after the second stage of a pair
// =============================================================================

module sbk_fft_twiddle
  import sbk_pkg::*;
  import sbk_fft_pkg::*;
#(
  parameter int SPAN = 16  // sub-block M of the stage pair
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       advance,
  input  logic           [SLOTS-1:0] inverse_by_slot,
  input  sbk_fft_beat_t              in_beat,
  input  sbk_fft_lanes_t             in_data,
  output sbk_fft_beat_t              out_beat,
  output sbk_fft_lanes_t             out_data
);

  localparam int SPAN_LOG = $clog2(SPAN);
  localparam int ANGLE_W = TWIDDLE_LOG2;
  localparam int OFFSET_W = TWIDDLE_LOG2 - 2;
  localparam int SLICES = 3;  // multiplier split
  localparam int SLICE_W = 6;
  localparam int PARTIAL_W = OPERAND_W + SLICE_W + 1;
  localparam int LATENCY = 5;
  localparam int STEP_W = LOG2_N + 2;  // n * E before scaling

  localparam logic [LOG2_N-1:0] SPAN_MASK = LOG2_N'(SPAN / 4 - 1);

  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1 << 15);

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;

  // ===========================================================================
  // Beat position and flags
  // ===========================================================================

  logic          [BEAT_IDX_W-1:0] count_q;
  logic          [BEAT_IDX_W-1:0] index;
  sbk_fft_beat_t [   LATENCY-2:0] beat_q;

  assign index = in_beat.first ? '0 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      beat_q  <= '0;
    end else if (advance) begin
      if (in_beat.valid) count_q <= index + 1'b1;
      beat_q[0] <= in_beat;
      for (int i = 1; i < LATENCY - 1; i++) beat_q[i] <= beat_q[i-1];
    end
  end

  // ===========================================================================
  // Angle index and octant folding
  // ===========================================================================

  // Position g + Q M/4 + n takes angle n * E[Q] * N/M, with E = [0, 2, 1, 3],
  // here in steps of the full-size table.

  logic           [LANES-1:0][OCTANT_ADDR_W-1:0] address_q;
  logic           [LANES-1:0]                    from_sine_q;
  logic           [LANES-1:0]                    re_negative_q;
  logic           [LANES-1:0]                    im_negative_q;
  sbk_fft_lanes_t                                data_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [  LOG2_N-1:0] position;
        logic [         1:0] quarter;
        logic [         1:0] multiple;
        logic [  STEP_W-1:0] step;
        logic [ ANGLE_W-1:0] angle;
        logic [         1:0] quadrant;
        logic [OFFSET_W-1:0] offset;
        logic                swap;
        position = {index, LANE_W'(lane)};
        quarter  = 2'(position >> (SPAN_LOG - 2));
        multiple = {quarter[0], quarter[1]};
        step     = STEP_W'(position & SPAN_MASK) * STEP_W'(multiple);
        angle    = ANGLE_W'(step << (TWIDDLE_LOG2 - SPAN_LOG));
        quadrant = angle[ANGLE_W-1-:2];
        offset   = angle[OFFSET_W-1:0];
        swap     = offset > OFFSET_W'(OCTANT);
        address_q[lane]     <= swap ? -offset : offset;
        from_sine_q[lane]   <= swap ^ quadrant[0];
        re_negative_q[lane] <= quadrant[1] ^ quadrant[0];
        im_negative_q[lane] <= quadrant[1] ^ !inverse_by_slot[in_beat.slot];
      end
      data_q <= in_data;
    end
  end

  // ===========================================================================
  // Table lookup and operand signs
  // ===========================================================================

  // The table holds magnitudes, so each twiddle sign moves onto the data:
  // re = (sr a_re) Cr + (-si a_im) Ci and im = (si a_re) Ci + (sr a_im) Cr.

  logic     [LANES-1:0][TWIDDLE_W-1:0] cosine;
  logic     [LANES-1:0][TWIDDLE_W-1:0] sine;
  logic     [LANES-1:0][TWIDDLE_W-1:0] real_mag_q;
  logic     [LANES-1:0][TWIDDLE_W-1:0] imag_mag_q;
  operand_t [LANES-1:0][          3:0] operand_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    sbk_fft_twiddle_rom u_rom (
      .address(address_q[lane]),
      .cosine (cosine[lane]),
      .sine   (sine[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        operand_t a_re;
        operand_t a_im;
        a_re = OPERAND_W'(data_q[lane].re);
        a_im = OPERAND_W'(data_q[lane].im);
        real_mag_q[lane]   <= from_sine_q[lane] ? sine[lane] : cosine[lane];
        imag_mag_q[lane]   <= from_sine_q[lane] ? cosine[lane] : sine[lane];
        operand_q[lane][0] <= re_negative_q[lane] ? -a_re : a_re;
        operand_q[lane][1] <= im_negative_q[lane] ? a_im : -a_im;
        operand_q[lane][2] <= im_negative_q[lane] ? -a_re : a_re;
        operand_q[lane][3] <= re_negative_q[lane] ? -a_im : a_im;
      end
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================

  // Each twiddle magnitude splits into three slices, so one stage holds a
  // 19 x 7 product rather than a full 19 x 17 one.

  partial_t [LANES-1:0][3:0][SLICES-1:0] partial_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int term = 0; term < 4; term++) begin
          logic [SLICES*SLICE_W-1:0] magnitude;
          if (term == 0 || term == 3) begin
            magnitude = (SLICES * SLICE_W)'(real_mag_q[lane]);
          end else begin
            magnitude = (SLICES * SLICE_W)'(imag_mag_q[lane]);
          end
          for (int slice = 0; slice < SLICES; slice++) begin
            logic signed [SLICE_W:0] digit;
            digit = {1'b0, magnitude[slice*SLICE_W+:SLICE_W]};
            partial_q[lane][term][slice] <= operand_q[lane][term] * digit;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Product sums, split at the rounding point
  // ===========================================================================

  // The rounded product is floor((sum + 2^15) / 2^16). Each shifted partial
  // t splits into t >>> 16 and its low 16 bits, so the quotient is the sum
  // of the high parts plus the carry out of the low parts and the rounding
  // constant. The low sum is only 16 bits wide, so this stage holds two
  // short adds instead of one 38-bit add, and the next stage adds the carry
  // of at most 3 bits where it added the rounding bit before.

  localparam int ROUND_SHIFT = 16;
  localparam int LOW_SUM_W = ROUND_SHIFT + 3;  // six terms and the constant
  localparam int CARRY_W = LOW_SUM_W - ROUND_SHIFT;

  typedef logic signed [WIDE_W-1:0] wide_t;

  wide_t [LANES-1:0]             re_high_q;
  wide_t [LANES-1:0]             im_high_q;
  logic  [LANES-1:0][CARRY_W-1:0] re_carry_q;
  logic  [LANES-1:0][CARRY_W-1:0] im_carry_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        wide_t                 re_high;
        wide_t                 im_high;
        logic  [LOW_SUM_W-1:0] re_low;
        logic  [LOW_SUM_W-1:0] im_low;
        re_high = '0;
        im_high = '0;
        re_low  = LOW_SUM_W'(HALF);
        im_low  = LOW_SUM_W'(HALF);
        for (int slice = 0; slice < SLICES; slice++) begin
          for (int term = 0; term < 4; term++) begin
            product_t shifted;
            shifted = PRODUCT_W'(partial_q[lane][term][slice]) <<< (slice * SLICE_W);
            if (term < 2) begin
              re_high += WIDE_W'(shifted >>> ROUND_SHIFT);
              re_low  += LOW_SUM_W'(shifted[ROUND_SHIFT-1:0]);
            end else begin
              im_high += WIDE_W'(shifted >>> ROUND_SHIFT);
              im_low  += LOW_SUM_W'(shifted[ROUND_SHIFT-1:0]);
            end
          end
        end
        re_high_q[lane]  <= re_high;
        im_high_q[lane]  <= im_high;
        re_carry_q[lane] <= re_low[LOW_SUM_W-1:ROUND_SHIFT];
        im_carry_q[lane] <= im_low[LOW_SUM_W-1:ROUND_SHIFT];
      end
    end
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  logic           [LANES-1:0] lane_hit;
  sbk_fft_lanes_t             rounded;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sbk_fft_sat_t re;
      sbk_fft_sat_t im;
      re               = saturate(re_high_q[lane] + WIDE_W'(re_carry_q[lane]));
      im               = saturate(im_high_q[lane] + WIDE_W'(im_carry_q[lane]));
      rounded[lane].re = re.value;
      rounded[lane].im = im.value;
      lane_hit[lane]   = (re.hit || im.hit) && beat_q[LATENCY-2].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= '0;
    end else if (advance) begin
      out_beat          <= beat_q[LATENCY-2];
      out_beat.overflow <= beat_q[LATENCY-2].overflow || (|lane_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) out_data <= rounded;
  end

endmodule
