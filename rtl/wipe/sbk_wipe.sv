// =============================================================================
// sbk_wipe.sv : resampler, carrier removal and block framing
// =============================================================================

module sbk_wipe
  import sbk_pkg::*;
  import sbk_wipe_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  sbk_block_if.sink    blocks,
  sbk_snap_if.wipe     snap,
  sbk_frame_if.source  frames,
  sbk_kill_if.sink     kill
);

  localparam int FARROW_LATENCY = 9;
  localparam int MIX_LATENCY    = FARROW_LATENCY + 2;
  localparam int OUT_DEPTH      = 16;
  localparam int OCCUPANCY_W    = $clog2(OUT_DEPTH) + 1;

  // ===========================================================================
  // Block setup and read requests
  // ===========================================================================

  logic                  block_valid;
  sbk_wipe_block_t       block;
  logic                  block_killed;
  logic                  block_pop;
  logic                  req_space;
  logic                  req_killed;

  sbk_wipe_setup u_setup (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (blocks.valid),
    .cmd            (blocks.cmd),
    .cmd_ready      (blocks.ready),
    .kill_valid     (kill.valid),
    .kill_tag       (kill.tag),
    .kill_whole_job (kill.whole_job),
    .req_valid      (snap.req_valid),
    .req            (snap.req),
    .req_ready      (snap.req_ready),
    .req_space      (req_space),
    .req_killed     (req_killed),
    .block_valid    (block_valid),
    .block          (block),
    .block_killed   (block_killed),
    .block_pop      (block_pop)
  );

  // ===========================================================================
  // Positions and sample window
  // ===========================================================================

  logic                                   credit;
  logic                                   fire;
  logic                                   tap_valid;
  logic [SLOT_W-1:0]                      tap_slot;
  logic                                   tap_first;
  logic                                   tap_last;
  logic [LANES-1:0][3:0][2*SAMPLE_W-1:0]  tap_codes;
  logic [LANES-1:0][U_W-1:0]              tap_u;
  logic [LANES-1:0][TABLE_W-1:0]          tap_angle;
  logic [SLOT_W-1:0]                      out_slot;
  sbk_tag_t                               out_tag;
  logic [K_W-1:0]                         out_block;
  logic                                   out_killed;
  logic                                   out_free;

  sbk_wipe_window u_window (
    .clk            (clk),
    .rst_n          (rst_n),
    .kill_valid     (kill.valid),
    .kill_tag       (kill.tag),
    .kill_whole_job (kill.whole_job),
    .block_valid    (block_valid),
    .block          (block),
    .block_killed   (block_killed),
    .block_pop      (block_pop),
    .req_push       (snap.req_valid && snap.req_ready),
    .req_tag        (snap.req.tag),
    .req_killed     (req_killed),
    .req_space      (req_space),
    .beat_valid     (snap.beat_valid),
    .beat_ready     (snap.beat_ready),
    .beat_samples   (snap.beat_samples),
    .beat_count     (snap.beat_count),
    .beat_last      (snap.beat_last),
    .credit         (credit),
    .fire           (fire),
    .tap_valid      (tap_valid),
    .tap_slot       (tap_slot),
    .tap_first      (tap_first),
    .tap_last       (tap_last),
    .tap_codes      (tap_codes),
    .tap_u          (tap_u),
    .tap_angle      (tap_angle),
    .out_slot       (out_slot),
    .out_tag        (out_tag),
    .out_block      (out_block),
    .out_killed     (out_killed),
    .out_free       (out_free)
  );

  // ===========================================================================
  // Interpolators and carrier table
  // ===========================================================================

  logic signed [LANES-1:0][Y_W-1:0]       y_re;
  logic signed [LANES-1:0][Y_W-1:0]       y_im;
  logic [FARROW_LATENCY-2:0][LANES-1:0][TABLE_W-1:0] angle_pipe;
  logic signed [LANES-1:0][7:0]           cosine;
  logic signed [LANES-1:0][7:0]           sine;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [3:0][SAMPLE_W-1:0] codes_re;
    logic [3:0][SAMPLE_W-1:0] codes_im;

    for (genvar k = 0; k < 4; k++) begin : g_tap
      assign codes_re[k] = tap_codes[l][k][SAMPLE_W-1:0];
      assign codes_im[k] = tap_codes[l][k][2*SAMPLE_W-1:SAMPLE_W];
    end

    sbk_farrow u_farrow_re (
      .clk   (clk),
      .codes (codes_re),
      .phase (tap_u[l]),
      .value (y_re[l])
    );

    sbk_farrow u_farrow_im (
      .clk   (clk),
      .codes (codes_im),
      .phase (tap_u[l]),
      .value (y_im[l])
    );

    sbk_nco_table u_table (
      .clk    (clk),
      .index  (angle_pipe[FARROW_LATENCY-2][l]),
      .cosine (cosine[l]),
      .sine   (sine[l])
    );
  end

  always_ff @(posedge clk) begin
    angle_pipe <= {angle_pipe[FARROW_LATENCY-3:0], tap_angle};
  end

  // ===========================================================================
  // Mixer
  // ===========================================================================

  logic signed [LANES-1:0][Y_W+7:0]       re_cos;
  logic signed [LANES-1:0][Y_W+7:0]       im_sin;
  logic signed [LANES-1:0][Y_W+7:0]       im_cos;
  logic signed [LANES-1:0][Y_W+7:0]       re_sin;
  sbk_cplx_t [LANES-1:0]                  mixed;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      re_cos[l] <= $signed(y_re[l]) * $signed(cosine[l]);
      im_sin[l] <= $signed(y_im[l]) * $signed(sine[l]);
      im_cos[l] <= $signed(y_im[l]) * $signed(cosine[l]);
      re_sin[l] <= $signed(y_re[l]) * $signed(sine[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      mixed[l].re <= re_cos[l] + im_sin[l];
      mixed[l].im <= im_cos[l] - re_sin[l];
    end
  end

  // ===========================================================================
  // Control delay
  // ===========================================================================

  logic [MIX_LATENCY-1:0]                 valid_pipe;
  logic [MIX_LATENCY-1:0][SLOT_W+1:0]     control_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[MIX_LATENCY-2:0], tap_valid};
  end

  always_ff @(posedge clk) begin
    control_pipe <= {control_pipe[MIX_LATENCY-2:0], {tap_slot, tap_first, tap_last}};
  end

  // ===========================================================================
  // Output buffer, credited at fire
  // ===========================================================================

  localparam int OUT_W = LANES * 2 * MANT_W + SLOT_W + 2;

  logic [OUT_W-1:0]                       out_word;
  sbk_cplx_t [LANES-1:0]                  out_data;
  logic                                   out_first;
  logic                                   out_last;
  logic                                   out_empty;
  logic                                   out_full;
  logic                                   out_pop;
  logic [OCCUPANCY_W-1:0]                 occupancy;

  sbk_stream_fifo #(
    .WIDTH (OUT_W),
    .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (valid_pipe[MIX_LATENCY-1] && !out_full),
    .push_data ({mixed, control_pipe[MIX_LATENCY-1]}),
    .pop       (out_pop),
    .pop_data  (out_word),
    .empty     (out_empty),
    .full      (out_full)
  );

  assign {out_data, out_slot, out_first, out_last} = out_word;
  assign out_pop  = frames.valid && frames.ready;
  assign out_free = out_pop && out_last;
  assign credit   = occupancy < OCCUPANCY_W'(OUT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) occupancy <= '0;
    else occupancy <= occupancy + OCCUPANCY_W'(fire) - OCCUPANCY_W'(out_pop);
  end

  // ===========================================================================
  // Frame stream
  // ===========================================================================

  // A kill takes effect from the next beat, because a stalled beat must
  // stay as it was shown.
  logic stalled;
  logic shown_killed;
  logic beat_killed;

  assign beat_killed = stalled ? shown_killed : out_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled      <= 1'b0;
      shown_killed <= 1'b0;
    end else begin
      stalled      <= frames.valid && !frames.ready;
      shown_killed <= beat_killed;
    end
  end

  always_comb begin
    frames.valid         = !out_empty;
    frames.data          = beat_killed ? '0 : out_data;
    frames.first         = out_first;
    frames.last          = out_last;
    frames.overflow      = 1'b0;
    frames.hdr           = '0;
    frames.hdr.tag       = out_tag;
    frames.hdr.kind      = FRAME_SIGNAL;
    frames.hdr.block     = out_block;
    frames.hdr.killed    = beat_killed;
  end

endmodule
