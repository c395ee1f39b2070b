// =============================================================================
// sbk_xmul.sv : frame sequencer and spectrum multiplier
// =============================================================================

module sbk_xmul
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  sbk_slot_if.sink    slots,
  sbk_block_if.source blocks,
  sbk_frame_if.sink   wipe_frames,
  sbk_frame_if.source fft_in,
  sbk_frame_if.sink   fft_out,
  sbk_plane_if.xmul   planes,
  sbk_code_if.xmul    code,
  sbk_kill_if.sink    kill
);

  // ===========================================================================
  // Internal connections
  // ===========================================================================

  // sequencer to feeder
  logic                                         feed_start;
  sbk_feed_frame_t                              feed_frame;
  logic                                         feed_busy;

  // frames inside the FFT
  logic                                         queue_push;
  sbk_out_frame_t                               queue_push_frame;
  logic                                         queue_pop;
  sbk_out_frame_t                               queue_head;
  logic                                         queue_empty;
  logic                                         queue_full;

  // code-chip store
  logic                                         chip_hold;
  logic                                         chip_idle;
  logic                                         chip_read;
  logic            [CHIP_ADDR_W-1:0]            chip_row_even;
  logic            [CHIP_ADDR_W-1:0]            chip_row_odd;
  logic            [           31:0]            chip_even;
  logic            [           31:0]            chip_odd;
  logic            [ CODE_SET_W-1:0]            data_set;
  logic            [ CODE_SET_W-1:0]            pilot_set;
  logic            [SECONDARY_W-1:0]            data_code;
  logic            [SECONDARY_W-1:0]            pilot_code;
  logic            [  SEC_LEN_W-1:0]            data_len;
  logic            [  SEC_LEN_W-1:0]            pilot_len;

  // spectrum store
  logic                                         spec_read;
  logic                                         spec_read_signal;
  logic                                         spec_read_pilot;
  logic            [     BEAT_W-1:0]            spec_read_beat;
  sbk_cplx_t       [      LANES-1:0]            spec_signal_data;
  sbk_cplx_t       [      LANES-1:0]            spec_code_data;
  logic                                         spec_write;
  sbk_spec_e                                    spec_target;
  logic            [     BEAT_W-1:0]            spec_write_beat;
  sbk_cplx_t       [      LANES-1:0]            spec_write_data;
  logic                                         spec_first;
  logic                                         spec_last;
  logic            [      EXP_W-1:0]            spec_write_exponent;
  logic            [            3:0]            spec_written;
  logic            [            3:0][EXP_W-1:0] spec_exponent;
  logic            [            3:0][ BL_W-1:0] spec_length;

  // interlock
  logic                                         hdr_load;
  logic                                         previous_open;
  logic                                         previous_same_job;
  logic            [      PHASE_W:0]            previous_read;
  logic            [      PHASE_W:0]            hdr_length;
  logic                                         hdr_pending;
  logic                                         hdr_taken;
  logic                                         wrote;
  sbk_tag_t                                     wrote_tag;
  logic                                         frame_done;
  logic                                         done_overflow;

  // ===========================================================================
  // Input side
  // ===========================================================================

  sbk_xmul_sequencer u_sequencer (
    .clk          (clk),
    .rst_n        (rst_n),
    .slots        (slots),
    .blocks       (blocks),
    .kill         (kill),
    .feed_start   (feed_start),
    .feed_frame   (feed_frame),
    .feed_busy    (feed_busy),
    .out_push     (queue_push),
    .out_frame    (queue_push_frame),
    .out_full     (queue_full),
    .spec_written (spec_written),
    .spec_exponent(spec_exponent),
    .spec_length  (spec_length),
    .data_set     (data_set),
    .pilot_set    (pilot_set),
    .data_code    (data_code),
    .pilot_code   (pilot_code),
    .data_len     (data_len),
    .pilot_len    (pilot_len),
    .hdr_valid    (hdr_pending),
    .hdr_ready    (hdr_taken),
    .hdr          (planes.hdr),
    .hdr_load     (hdr_load)
  );

  sbk_xmul_feed u_feed (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (feed_start),
    .frame           (feed_frame),
    .busy            (feed_busy),
    .wipe_frames     (wipe_frames),
    .fft_in          (fft_in),
    .kill            (kill),
    .chip_hold       (chip_hold),
    .chip_idle       (chip_idle),
    .chip_read       (chip_read),
    .chip_row_even   (chip_row_even),
    .chip_row_odd    (chip_row_odd),
    .chip_even       (chip_even),
    .chip_odd        (chip_odd),
    .spec_read       (spec_read),
    .spec_signal     (spec_read_signal),
    .spec_pilot      (spec_read_pilot),
    .spec_beat       (spec_read_beat),
    .spec_signal_data(spec_signal_data),
    .spec_code_data  (spec_code_data)
  );

  sbk_xmul_code_store u_code_store (
    .clk          (clk),
    .rst_n        (rst_n),
    .code         (code),
    .chip_hold    (chip_hold),
    .chip_idle    (chip_idle),
    .read_en      (chip_read),
    .read_row_even(chip_row_even),
    .read_row_odd (chip_row_odd),
    .read_even    (chip_even),
    .read_odd     (chip_odd),
    .data_set     (data_set),
    .pilot_set    (pilot_set),
    .data_code    (data_code),
    .pilot_code   (pilot_code),
    .data_len     (data_len),
    .pilot_len    (pilot_len)
  );

  // ===========================================================================
  // Spectra
  // ===========================================================================

  sbk_xmul_spectrum_store u_spectrum_store (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_en         (spec_write),
    .wr_target     (spec_target),
    .wr_beat       (spec_write_beat),
    .wr_data       (spec_write_data),
    .wr_first      (spec_first),
    .wr_last       (spec_last),
    .wr_exponent   (spec_write_exponent),
    .written       (spec_written),
    .exponent      (spec_exponent),
    .max_length    (spec_length),
    .rd_en         (spec_read),
    .rd_signal     (spec_read_signal),
    .rd_pilot      (spec_read_pilot),
    .rd_beat       (spec_read_beat),
    .rd_signal_data(spec_signal_data),
    .rd_code_data  (spec_code_data)
  );

  // ===========================================================================
  // Output side
  // ===========================================================================

  assign hdr_length = planes.hdr.tag.noise ? (PHASE_W + 1)'(NP)
                                           : (PHASE_W + 1)'(1) << planes.hdr.log2_w;

  sbk_xmul_frame_queue u_frame_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (queue_push),
    .push_frame(queue_push_frame),
    .pop       (queue_pop),
    .head      (queue_head),
    .empty     (queue_empty),
    .full      (queue_full),
    .kill      (kill)
  );

  sbk_xmul_window u_window (
    .clk              (clk),
    .rst_n            (rst_n),
    .fft_out          (fft_out),
    .kill             (kill),
    .frame            (queue_head),
    .frame_empty      (queue_empty),
    .frame_pop        (queue_pop),
    .spec_write       (spec_write),
    .spec_target      (spec_target),
    .spec_beat        (spec_write_beat),
    .spec_data        (spec_write_data),
    .spec_first       (spec_first),
    .spec_last        (spec_last),
    .spec_exponent    (spec_write_exponent),
    .wr_ready         (planes.wr_ready),
    .wr_valid         (planes.wr_valid),
    .wr_plane         (planes.wr_plane),
    .wr_index         (planes.wr_index),
    .wr_data          (planes.wr_data),
    .wr_final         (planes.wr_final),
    .wr_exponent      (planes.wr_exponent),
    .wr_block         (planes.wr_block),
    .wr_first         (planes.wr_first),
    .hdr_pending      (hdr_pending),
    .hdr_tag          (planes.hdr.tag),
    .previous_open    (previous_open),
    .previous_same_job(previous_same_job),
    .previous_read    (previous_read),
    .wrote            (wrote),
    .wrote_tag        (wrote_tag),
    .frame_done       (frame_done),
    .done_overflow    (done_overflow)
  );

  sbk_xmul_interlock u_interlock (
    .clk              (clk),
    .rst_n            (rst_n),
    .kill             (kill),
    .read_count       (planes.read_count),
    .read_all         (planes.read_all),
    .end_valid        (planes.end_valid),
    .end_ready        (planes.end_ready),
    .end_tag          (planes.end_tag),
    .end_overflow     (planes.end_overflow),
    .end_killed       (planes.end_killed),
    .hdr_pending      (hdr_pending),
    .hdr_tag          (planes.hdr.tag),
    .hdr_full         (planes.hdr.mode == MODE_FULL),
    .hdr_load         (hdr_load),
    .hdr_length       (hdr_length),
    .hdr_ready        (planes.hdr_ready),
    .hdr_valid        (planes.hdr_valid),
    .hdr_taken        (hdr_taken),
    .write_tag        (queue_head.tag),
    .wrote            (wrote),
    .wrote_tag        (wrote_tag),
    .frame_done       (frame_done),
    .done_tag         (queue_head.tag),
    .done_kind        (queue_head.kind),
    .done_killed      (queue_head.killed),
    .done_slot_first  (queue_head.slot_first),
    .done_final       (queue_head.final_frame),
    .done_parity      (queue_head.parity),
    .done_safe        (queue_head.safe),
    .done_overflow    (done_overflow),
    .previous_open    (previous_open),
    .previous_same_job(previous_same_job),
    .previous_read    (previous_read)
  );

endmodule
