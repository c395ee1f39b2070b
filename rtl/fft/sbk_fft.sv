// =============================================================================
// sbk_fft.sv : streaming radix-2^2 SDF FFT and IFFT, four lanes
// =============================================================================

module sbk_fft
  import sbk_pkg::*;
  import sbk_fft_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
        sbk_frame_if.sink   in_frames,
        sbk_frame_if.source out_frames
);

  localparam int STAGES = FFT_STAGES;

  logic                                   advance;
  logic           [ SLOTS-1:0]            inverse_by_slot;
  logic           [STAGES-1:0][SLOTS-1:0] scale_by_stage;
  sbk_fft_beat_t                          stage_beat      [STAGES+1];
  sbk_fft_lanes_t                         stage_data      [STAGES+1];
  sbk_fft_beat_t                          radix_beat      [  STAGES];
  sbk_fft_lanes_t                         radix_data      [  STAGES];

  // ===========================================================================
  // Frames, input and output
  // ===========================================================================

  sbk_fft_frames u_frames (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_frames      (in_frames),
    .out_frames     (out_frames),
    .advance        (advance),
    .inverse_by_slot(inverse_by_slot),
    .scale_by_stage (scale_by_stage),
    .first_beat     (stage_beat[0]),
    .first_data     (stage_data[0]),
    .final_beat     (stage_beat[STAGES]),
    .final_data     (stage_data[STAGES])
  );

  // ===========================================================================
  // Stages
  // ===========================================================================

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int PAIR_SPAN = N >> (s - s % 2);

    // Butterflies at distance 4 and more run in delay lines, the last two
    // across the lanes of a beat.
    if (s < STAGES - 2) begin : g_sdf
      sbk_fft_sdf #(
        .STAGE(s)
      ) u_sdf (
        .clk          (clk),
        .rst_n        (rst_n),
        .advance      (advance),
        .scale_by_slot(scale_by_stage[s]),
        .in_beat      (stage_beat[s]),
        .in_data      (stage_data[s]),
        .out_beat     (radix_beat[s]),
        .out_data     (radix_data[s])
      );
    end else begin : g_cross
      sbk_fft_cross #(
        .STAGE(s)
      ) u_cross (
        .clk          (clk),
        .rst_n        (rst_n),
        .advance      (advance),
        .scale_by_slot(scale_by_stage[s]),
        .in_beat      (stage_beat[s]),
        .in_data      (stage_data[s]),
        .out_beat     (radix_beat[s]),
        .out_data     (radix_data[s])
      );
    end

    // Rotation inside a pair, twiddle after it
    if (s % 2 == 0 && s + 1 < STAGES) begin : g_rotate
      sbk_fft_rotate #(
        .SPAN(PAIR_SPAN)
      ) u_rotate (
        .clk            (clk),
        .rst_n          (rst_n),
        .advance        (advance),
        .inverse_by_slot(inverse_by_slot),
        .in_beat        (radix_beat[s]),
        .in_data        (radix_data[s]),
        .out_beat       (stage_beat[s+1]),
        .out_data       (stage_data[s+1])
      );
    end else if (s % 2 == 1 && PAIR_SPAN >= 8) begin : g_twiddle
      sbk_fft_twiddle #(
        .SPAN(PAIR_SPAN)
      ) u_twiddle (
        .clk            (clk),
        .rst_n          (rst_n),
        .advance        (advance),
        .inverse_by_slot(inverse_by_slot),
        .in_beat        (radix_beat[s]),
        .in_data        (radix_data[s]),
        .out_beat       (stage_beat[s+1]),
        .out_data       (stage_data[s+1])
      );
    end else begin : g_through
      assign stage_beat[s+1] = radix_beat[s];
      assign stage_data[s+1] = radix_data[s];
    end
  end

endmodule
