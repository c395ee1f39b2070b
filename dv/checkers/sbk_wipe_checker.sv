// =============================================================================
// sbk_wipe_checker.sv : wipe stream and window assertions
// =============================================================================

module sbk_wipe_checker
  import sbk_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,

  // block commands, snapshot requests and beats
  input logic                   block_ready,
  input logic                   req_valid,
  input logic                   req_ready,
  input sbk_read_req_t          req,
  input logic                   beat_valid,
  input logic                   beat_ready,
  input logic [3:0]             beat_count,

  // frames
  input logic                   frame_valid,
  input logic                   frame_ready,
  input sbk_cplx_t [LANES-1:0]  frame_data,
  input sbk_frame_hdr_t         frame_hdr,
  input logic                   frame_first,
  input logic                   frame_last,

  // internal state
  input logic                   out_push,
  input logic                   out_full,
  input logic [4:0]             occupancy,
  input logic [4:0]             window_count,
  input logic                   live_last_fire,
  input logic [4:0]             need
);

  localparam int OUT_DEPTH = 16;
  localparam int WINDOW    = 24;
  localparam int BEAT_W    = $clog2(FRAME_CYCLES);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(req))
  else $error("sbk_wipe: read request changed while stalled");

  assert_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_data
  ) && $stable(
      frame_hdr
  ) && $stable(
      frame_first
  ) && $stable(
      frame_last
  ))
  else $error("sbk_wipe: frame beat changed while stalled");

  assert_beat_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_valid && beat_ready |-> beat_count >= 4'd1 && beat_count <= 4'(INGEST_BEAT)
  )
  else $error("sbk_wipe: beat of %0d samples", beat_count);

  assert_reset_quiet :
  assert property (@(posedge clk) $rose(rst_n) |-> !frame_valid && !req_valid)
  else $error("sbk_wipe: output valid in the first cycle after reset");

  assert_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !block_ready && !beat_ready)
  else $error("sbk_wipe: input accepted in reset");

  // ===========================================================================
  // Frames
  // ===========================================================================

  logic [BEAT_W-1:0] beat_index;
  sbk_tag_t          frame_tag;
  logic [K_W-1:0]    frame_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (frame_valid && frame_ready) begin
      beat_index <= beat_index + 1'b1;
      if (frame_first) begin
        frame_tag   <= frame_hdr.tag;
        frame_block <= frame_hdr.block;
      end
    end
  end

  assert_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> frame_first == (beat_index == '0))
  else $error("sbk_wipe: first flag on beat %0d", beat_index);

  assert_frame_last :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> frame_last == (beat_index == '1))
  else $error("sbk_wipe: last flag on beat %0d", beat_index);

  assert_frame_header :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_valid && !frame_first |-> frame_hdr.tag == frame_tag && frame_hdr.block == frame_block
  )
  else $error("sbk_wipe: header changed inside a frame");

  assert_frame_kind :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    frame_valid |-> frame_hdr.kind == FRAME_SIGNAL && !frame_hdr.inverse && frame_hdr.exponent == '0
  )
  else $error("sbk_wipe: frame kind or exponent");

  assert_killed_zero :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_hdr.killed |-> frame_data == '0)
  else $error("sbk_wipe: killed beat carries data");

  // ===========================================================================
  // Buffers
  // ===========================================================================

  assert_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full)
  else $error("sbk_wipe: output buffer overflow");

  assert_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 5'(OUT_DEPTH))
  else $error("sbk_wipe: %0d beats credited", occupancy);

  assert_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_count <= 5'(WINDOW))
  else $error("sbk_wipe: window holds %0d samples", window_count);

  // The request ends at floor(P) + 2 of the block's last output, so the
  // window holds exactly the last cycle's taps when that cycle fires.
  assert_window_exact :
  assert property (@(posedge clk) disable iff (!rst_n) live_last_fire |-> window_count == need)
  else $error("sbk_wipe: %0d samples left at the end of a block, %0d needed", window_count, need);

  cover_stall :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready);

  cover_killed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_hdr.killed && frame_last);

endmodule

bind sbk_wipe sbk_wipe_checker u_wipe_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .block_ready    (blocks.ready),
  .req_valid      (snap.req_valid),
  .req_ready      (snap.req_ready),
  .req            (snap.req),
  .beat_valid     (snap.beat_valid),
  .beat_ready     (snap.beat_ready),
  .beat_count     (snap.beat_count),
  .frame_valid    (frames.valid),
  .frame_ready    (frames.ready),
  .frame_data     (frames.data),
  .frame_hdr      (frames.hdr),
  .frame_first    (frames.first),
  .frame_last     (frames.last),
  .out_push       (valid_pipe[MIX_LATENCY-1]),
  .out_full       (out_full),
  .occupancy      (occupancy),
  .window_count   (u_window.window_count),
  .live_last_fire (u_window.live_fire && u_window.step.last),
  .need           (u_window.need)
);
