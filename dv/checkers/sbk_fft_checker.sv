// =============================================================================
// sbk_fft_checker.sv : assertions on the FFT frame streams
// =============================================================================

module sbk_fft_checker
  import sbk_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       in_valid,
  input logic                       in_ready,
  input sbk_cplx_t      [LANES-1:0] in_data,
  input sbk_frame_hdr_t             in_hdr,
  input logic                       in_first,
  input logic                       in_last,
  input logic                       out_valid,
  input logic                       out_ready,
  input sbk_cplx_t      [LANES-1:0] out_data,
  input sbk_frame_hdr_t             out_hdr,
  input logic                       out_first,
  input logic                       out_last,
  input logic                       out_overflow
);

  localparam int BEATS = N / LANES;
  localparam int BEAT_W = LOG2_N - 2;
  localparam int PENDING = 8;  // frames between the streams
  localparam int PENDING_W = $clog2(PENDING);

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  localparam int IN_PAYLOAD_W = $bits(in_data) + $bits(in_hdr) + 2;
  localparam int OUT_PAYLOAD_W = $bits(out_data) + $bits(out_hdr) + 3;

  logic [ IN_PAYLOAD_W-1:0] in_payload;
  logic [OUT_PAYLOAD_W-1:0] out_payload;
  logic [ IN_PAYLOAD_W-1:0] in_payload_q;
  logic [OUT_PAYLOAD_W-1:0] out_payload_q;

  assign in_payload  = {in_data, in_hdr, in_first, in_last};
  assign out_payload = {out_data, out_hdr, out_first, out_last, out_overflow};

  always_ff @(posedge clk) begin
    in_payload_q  <= in_payload;
    out_payload_q <= out_payload;
  end

  assert_in_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && in_valid && !in_ready |=> in_valid && in_payload === in_payload_q
  )
  else $error("sbk_fft: input beat changed while waiting for ready");

  assert_out_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && out_valid && !out_ready |=> out_valid && out_payload === out_payload_q
  )
  else $error("sbk_fft: output beat changed while waiting for ready");

  assert_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_hdr))
  else $error("sbk_fft: unknown input header");

  assert_in_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
    {in_first, in_last}
  ))
  else $error("sbk_fft: unknown input first or last");

  assert_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_hdr))
  else $error("sbk_fft: unknown output header");

  assert_out_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
    {out_first, out_last, out_overflow}
  ))
  else $error("sbk_fft: unknown output first, last or overflow");

  // No transfer is accepted while the unit is in reset
  assert_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("sbk_fft: input ready during reset");

  // ===========================================================================
  // Frame framing
  // ===========================================================================

  logic           [BEAT_W-1:0] in_beat_q;
  logic           [BEAT_W-1:0] out_beat_q;
  sbk_frame_hdr_t              in_hdr_q;
  sbk_frame_hdr_t              out_hdr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat_q  <= '0;
      out_beat_q <= '0;
      in_hdr_q   <= '0;
      out_hdr_q  <= '0;
    end else begin
      if (in_fire) in_beat_q <= in_beat_q + 1'b1;
      if (out_fire) out_beat_q <= out_beat_q + 1'b1;
      if (in_fire && in_first) in_hdr_q <= in_hdr;
      if (out_fire && out_first) out_hdr_q <= out_hdr;
    end
  end

  assert_in_first :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_first == (in_beat_q == '0))
  else $error("sbk_fft: input first flag off beat 0");

  assert_in_last :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    in_fire |-> in_last == (in_beat_q == BEAT_W'(BEATS - 1))
  )
  else $error("sbk_fft: input last flag off beat %0d", BEATS - 1);

  assert_out_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_first == (out_beat_q == '0))
  else $error("sbk_fft: output first flag off beat 0");

  assert_out_last :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_fire |-> out_last == (out_beat_q == BEAT_W'(BEATS - 1))
  )
  else $error("sbk_fft: output last flag off beat %0d", BEATS - 1);

  // A source cut short by a kill raises the killed flag inside the frame.
  function automatic sbk_frame_hdr_t steady_fields(input sbk_frame_hdr_t hdr);
    sbk_frame_hdr_t fields;
    fields        = hdr;
    fields.killed = 1'b0;
    return fields;
  endfunction

  assert_in_hdr_steady :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    in_fire && !in_first |-> steady_fields(in_hdr) == steady_fields(in_hdr_q)
  )
  else $error("sbk_fft: input header changed inside a frame");

  assert_out_hdr_steady :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_fire && !out_first |-> out_hdr == out_hdr_q
  )
  else $error("sbk_fft: output header changed inside a frame");

  // ===========================================================================
  // Frame order and output header
  // ===========================================================================

  // Each input frame queues the header it must leave with, that is its own
  // header with the scaled stage count added to the exponent.

  sbk_frame_hdr_t [  PENDING-1:0] pending_q;
  logic           [PENDING_W-1:0] push_q;
  logic           [PENDING_W-1:0] pop_q;
  logic           [  PENDING_W:0] count_q;
  sbk_frame_hdr_t                 expected;
  logic                           push;
  logic                           pop;

  assign push = in_fire && in_first;
  assign pop  = out_fire && out_first;

  always_comb begin
    expected          = in_hdr;
    expected.exponent = in_hdr.exponent + EXP_W'($countones(in_hdr.sched));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q  <= '0;
      pop_q   <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        pending_q[push_q] <= expected;
        push_q            <= push_q + 1'b1;
      end
      if (pop) pop_q <= pop_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  assert_out_has_input :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0)
  else $error("sbk_fft: output frame with no input frame");

  assert_out_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pop && count_q != '0 |-> out_hdr == pending_q[pop_q]
  )
  else $error("sbk_fft: output header %h out of order or with a wrong exponent", out_hdr);

  assert_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= (PENDING_W + 1)'(PENDING))
  else $error("sbk_fft: more than %0d frames inside", PENDING);

endmodule

bind sbk_fft sbk_fft_checker u_fft_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .in_valid    (in_frames.valid),
  .in_ready    (in_frames.ready),
  .in_data     (in_frames.data),
  .in_hdr      (in_frames.hdr),
  .in_first    (in_frames.first),
  .in_last     (in_frames.last),
  .out_valid   (out_frames.valid),
  .out_ready   (out_frames.ready),
  .out_data    (out_frames.data),
  .out_hdr     (out_frames.hdr),
  .out_first   (out_frames.first),
  .out_last    (out_frames.last),
  .out_overflow(out_frames.overflow)
);
