// =============================================================================
// sbk_xmul_window.sv : FFT output routing and window filter
// =============================================================================

module sbk_xmul_window
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  sbk_frame_if.sink fft_out,
  sbk_kill_if.sink  kill,

  // frames inside the FFT, whose overflow fields the interlock reads
  /* verilator lint_off UNUSEDSIGNAL */
  input  sbk_out_frame_t frame,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic           frame_empty,
  output logic           frame_pop,

  // spectrum store writes
  output logic                   spec_write,
  output sbk_spec_e              spec_target,
  output logic      [BEAT_W-1:0] spec_beat,
  output sbk_cplx_t [ LANES-1:0] spec_data,
  output logic                   spec_first,
  output logic                   spec_last,
  output logic      [ EXP_W-1:0] spec_exponent,

  // plane writes
  input  logic                                   wr_ready,
  output logic      [      1:0]                  wr_valid,
  output logic      [      1:0][PLANE_IDX_W-1:0] wr_plane,
  output logic      [      1:0][    PHASE_W-1:0] wr_index,
  output sbk_cplx_t [      1:0]                  wr_data,
  output logic      [      1:0]                  wr_final,
  output logic      [EXP_W-1:0]                  wr_exponent,
  output logic      [  K_W-1:0]                  wr_block,
  output logic                                   wr_first,

  // interlock
  input  logic                 hdr_pending,
  input  sbk_tag_t             hdr_tag,
  input  logic                 previous_open,
  input  logic                 previous_same_job,
  input  logic     [PHASE_W:0] previous_read,
  output logic                 wrote,
  output sbk_tag_t             wrote_tag,
  output logic                 frame_done,
  output logic                 done_overflow
);

  localparam int SKID_DEPTH = 2;

  typedef struct packed {
    sbk_cplx_t [LANES-1:0] data;
    logic [EXP_W-1:0]      exponent;
    logic                  killed;
    logic                  last;
    logic                  overflow;
  } out_beat_t;

  out_beat_t                           skid           [SKID_DEPTH];
  logic                                skid_write;
  logic                                skid_read;
  logic                                skid_write_ptr;
  logic      [       1:0]              skid_count;
  out_beat_t                           head;
  logic                                head_valid;
  logic                                consume;

  logic      [BEAT_W-1:0]              beat;
  logic      [ PHASE_W:0]              write_count;

  logic                                inverse;
  logic                                killed;
  logic      [BEAT_W-1:0]              beat_reversed;
  logic      [       1:0][PHASE_W-1:0] lag;
  logic      [       1:0][PHASE_W-1:0] window_index;
  logic      [       1:0]              keep;
  logic      [ PHASE_W:0]              keep_count;
  logic      [ PHASE_W:0]              write_next;
  logic                                read_one;
  logic                                read_two;
  logic                                interlock_ok;
  logic                                header_ok;
  logic                                may_write;

  // ===========================================================================
  // Skid buffer
  // ===========================================================================

  // fft_out.ready comes from a register so that the combiner's wr_ready does
  // not reach the FFT pipeline enable in the same cycle.
  assign fft_out.ready = rst_n && (skid_count != 2'(SKID_DEPTH));
  assign skid_write    = fft_out.valid && fft_out.ready;
  assign head_valid    = skid_count != '0;
  assign head          = skid[skid_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_count     <= '0;
      skid_read      <= 1'b0;
      skid_write_ptr <= 1'b0;
    end else begin
      skid_count <= skid_count + 2'(skid_write) - 2'(consume);
      if (consume) skid_read <= !skid_read;
      if (skid_write) skid_write_ptr <= !skid_write_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_write) begin
      skid[skid_write_ptr] <= '{
          data: fft_out.data,
          exponent: fft_out.hdr.exponent,
          killed: fft_out.hdr.killed,
          last: fft_out.last,
          overflow: fft_out.overflow
      };
    end
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  assign inverse = frame.kind[2];
  assign killed  = frame.killed || head.killed;

  always_comb begin
    for (int b = 0; b < BEAT_W; b++) beat_reversed[b] = beat[BEAT_W-1-b];
  end

  // Output lanes 0 and 2 carry lags bitrev(4c) and bitrev(4c) + N/4.
  always_comb begin
    lag[0] = PHASE_W'(beat_reversed);
    lag[1] = {1'b1, beat_reversed};
    for (int p = 0; p < 2; p++) begin
      window_index[p] = lag[p] - frame.w0;
      keep[p]         = frame.tag.noise || ((window_index[p] >> frame.log2_w) == '0);
    end
  end

  assign keep_count = (PHASE_W + 1)'(keep[0]) + (PHASE_W + 1)'(keep[1]);
  assign write_next = write_count + 1'b1;

  // Both comparisons run beside the window filter, which only picks one.
  assign read_one = previous_read > write_count;
  assign read_two = previous_read > write_next;

  // Full-code-space writes need no term here. Their bin header waits for
  // read_all, so no other bin is open once the bin's first write is allowed.
  assign interlock_ok = !previous_open
                     || (previous_same_job && ((keep == 2'b11) ? read_two : read_one));
  assign header_ok = !frame.header_frame || !(hdr_pending && (hdr_tag == frame.tag));
  assign may_write    = head_valid && !frame_empty && inverse && !killed
                     && interlock_ok && header_ok && !kill.valid;

  // ===========================================================================
  // Plane writes
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      wr_valid[p] = may_write && keep[p];
      wr_plane[p] = frame.plane;
      wr_index[p] = frame.tag.noise ? lag[p] : window_index[p];
      wr_data[p]  = head.data[2*p];
      wr_final[p] = frame.final_frame;
    end
  end

  assign wr_exponent = head.exponent;
  assign wr_block    = frame.block;
  assign wr_first    = beat == '0;

  always_comb begin
    consume = 1'b0;
    if (head_valid && !frame_empty && !kill.valid) begin
      if (!inverse || killed) consume = 1'b1;
      else if (keep == '0) consume = 1'b1;
      else consume = may_write && wr_ready;
    end
  end

  // ===========================================================================
  // Frame progress
  // ===========================================================================

  assign frame_pop = consume && head.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat        <= '0;
      write_count <= '0;
    end else begin
      if (consume) begin
        beat <= beat + 1'b1;
        if (may_write) write_count <= write_count + keep_count;
        if (head.last) begin
          beat        <= '0;
          write_count <= '0;
        end
      end
    end
  end

  assign wrote         = consume && may_write && (keep != '0);
  assign wrote_tag     = frame.tag;

  assign frame_done    = frame_pop;
  assign done_overflow = head.overflow;

  // ===========================================================================
  // Spectrum writes
  // ===========================================================================

  always_comb begin
    spec_write    = consume && !inverse && !killed;
    spec_beat     = beat;
    spec_data     = head.data;
    spec_first    = beat == '0;
    spec_last     = head.last;
    spec_exponent = head.exponent;
    case (frame.kind)
      FRAME_SIGNAL:    spec_target = frame.signal_buffer ? SPEC_SIGNAL1 : SPEC_SIGNAL0;
      FRAME_REPLICA_P: spec_target = SPEC_CODE_P;
      default:         spec_target = SPEC_CODE_D;
    endcase
  end

endmodule
