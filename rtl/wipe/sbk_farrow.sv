// =============================================================================
// sbk_farrow.sv : cubic Catmull-Rom interpolator, one component
// =============================================================================

module sbk_farrow
  import sbk_pkg::*;
  import sbk_wipe_pkg::*;
(
  input  logic                        clk,
  input  logic [3:0][SAMPLE_W-1:0]    codes,     // x(-1), x(0), x(1), x(2)
  input  logic [U_W-1:0]              phase,
  output logic signed [Y_W-1:0]       value
);

  localparam int PHASE_BITS = U_W;
  localparam int HALF       = PHASE_BITS / 2;
  localparam int V_W        = 18;                    // v2 and v1
  localparam int H3_W       = 21;
  localparam int PART_W     = V_W + HALF + 1;
  localparam int H_W        = V_W + PHASE_BITS + 1;
  localparam int X_W        = SAMPLE_W + 2;          // odd value, -15 to 15
  localparam int A01_W      = 7;
  localparam int A2_W       = 10;
  localparam int A3_W       = 9;

  // ===========================================================================
  // Samples and coefficients
  // ===========================================================================

  logic signed [X_W-1:0] sample[4];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      sample[i] = $signed({1'b0, codes[i], 1'b0}) - $signed(X_W'(15));
    end
  end

  logic signed [A01_W-1:0]            a0_s1;
  logic signed [A01_W-1:0]            a1_s1;
  logic signed [A2_W-1:0]            a2_s1;
  logic signed [A3_W-1:0]            a3_s1;
  logic [PHASE_BITS-1:0]        phase_s1;

  always_ff @(posedge clk) begin
    a0_s1    <= A01_W'(sample[1]) <<< 1;
    a1_s1    <= A01_W'(sample[2]) - A01_W'(sample[0]);
    a2_s1    <= (A2_W'(sample[0]) <<< 1) - A2_W'(sample[1]) * $signed(A2_W'(5))
              + (A2_W'(sample[2]) <<< 2) - A2_W'(sample[3]);
    a3_s1    <= A3_W'(sample[1]) * $signed(A3_W'(3)) - A3_W'(sample[0])
              - A3_W'(sample[2]) * $signed(A3_W'(3)) + A3_W'(sample[3]);
    phase_s1 <= phase;
  end

  // ===========================================================================
  // Horner step 3
  // ===========================================================================

  logic signed [H3_W-1:0]       h3_s2;
  logic signed [A01_W-1:0]            a0_s2;
  logic signed [A01_W-1:0]            a1_s2;
  logic signed [A2_W-1:0]            a2_s2;
  logic [PHASE_BITS-1:0]        phase_s2;

  always_ff @(posedge clk) begin
    h3_s2    <= H3_W'(a3_s1) * $signed({1'b0, phase_s1});
    a0_s2    <= a0_s1;
    a1_s2    <= a1_s1;
    a2_s2    <= a2_s1;
    phase_s2 <= phase_s1;
  end

  logic signed [V_W-1:0]        v2_s3;
  logic signed [A01_W-1:0]            a0_s3;
  logic signed [A01_W-1:0]            a1_s3;
  logic [PHASE_BITS-1:0]        phase_s3;

  always_ff @(posedge clk) begin
    v2_s3    <= V_W'(h3_s2 >>> 4) + (V_W'(a2_s2) <<< 8);
    a0_s3    <= a0_s2;
    a1_s3    <= a1_s2;
    phase_s3 <= phase_s2;
  end

  // ===========================================================================
  // Horner step 2, multiply split over two stages
  // ===========================================================================

  logic signed [PART_W-1:0]     h2_high_s4;
  logic signed [PART_W-1:0]     h2_low_s4;
  logic signed [A01_W-1:0]            a0_s4;
  logic signed [A01_W-1:0]            a1_s4;
  logic [PHASE_BITS-1:0]        phase_s4;

  always_ff @(posedge clk) begin
    h2_high_s4 <= PART_W'(v2_s3) * $signed({1'b0, phase_s3[PHASE_BITS-1:HALF]});
    h2_low_s4  <= PART_W'(v2_s3) * $signed({1'b0, phase_s3[HALF-1:0]});
    a0_s4      <= a0_s3;
    a1_s4      <= a1_s3;
    phase_s4   <= phase_s3;
  end

  logic signed [H_W-1:0]        h2_s5;
  logic signed [A01_W-1:0]            a0_s5;
  logic signed [A01_W-1:0]            a1_s5;
  logic [PHASE_BITS-1:0]        phase_s5;

  always_ff @(posedge clk) begin
    h2_s5    <= (H_W'(h2_high_s4) <<< HALF) + H_W'(h2_low_s4);
    a0_s5    <= a0_s4;
    a1_s5    <= a1_s4;
    phase_s5 <= phase_s4;
  end

  logic signed [V_W-1:0]        v1_s6;
  logic signed [A01_W-1:0]            a0_s6;
  logic [PHASE_BITS-1:0]        phase_s6;

  always_ff @(posedge clk) begin
    v1_s6    <= V_W'(h2_s5 >>> 12) + (V_W'(a1_s5) <<< 8);
    a0_s6    <= a0_s5;
    phase_s6 <= phase_s5;
  end

  // ===========================================================================
  // Horner step 1, multiply split over two stages
  // ===========================================================================

  logic signed [PART_W-1:0]     h1_high_s7;
  logic signed [PART_W-1:0]     h1_low_s7;
  logic signed [A01_W-1:0]            a0_s7;

  always_ff @(posedge clk) begin
    h1_high_s7 <= PART_W'(v1_s6) * $signed({1'b0, phase_s6[PHASE_BITS-1:HALF]});
    h1_low_s7  <= PART_W'(v1_s6) * $signed({1'b0, phase_s6[HALF-1:0]});
    a0_s7      <= a0_s6;
  end

  logic signed [H_W-1:0]        h1_s8;
  logic signed [A01_W-1:0]            a0_s8;

  always_ff @(posedge clk) begin
    h1_s8 <= (H_W'(h1_high_s7) <<< HALF) + H_W'(h1_low_s7);
    a0_s8 <= a0_s7;
  end

  // ===========================================================================
  // Constant term and rounding
  // ===========================================================================

  // a0 * 2^8 has clear low bits, so the rounding constant 16 is merged in.
  logic signed [V_W-1:0]        constant_term;
  logic signed [V_W-1:0]        v0_rounded;

  assign constant_term = (V_W'(a0_s8) <<< 8) | V_W'(16);
  assign v0_rounded    = V_W'(h1_s8 >>> 12) + constant_term;

  always_ff @(posedge clk) begin
    value <= Y_W'(v0_rounded >>> 5);
  end

endmodule
