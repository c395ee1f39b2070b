// =============================================================================
// sbk_xmul_feed.sv : FFT input multiplexer and beat pipeline
// =============================================================================

module sbk_xmul_feed
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // frame from the sequencer
  input  logic            start,
  input  sbk_feed_frame_t frame,
  output logic            busy,

  sbk_frame_if.sink   wipe_frames,
  sbk_frame_if.source fft_in,
  sbk_kill_if.sink    kill,

  // code-chip store
  output logic                   chip_hold,
  input  logic                   chip_idle,
  output logic                   chip_read,
  output logic [CHIP_ADDR_W-1:0] chip_row_even,
  output logic [CHIP_ADDR_W-1:0] chip_row_odd,
  input  logic [           31:0] chip_even,
  input  logic [           31:0] chip_odd,

  // spectrum store
  output logic                   spec_read,
  output logic                   spec_signal,
  output logic                   spec_pilot,
  output logic      [BEAT_W-1:0] spec_beat,
  input  sbk_cplx_t [ LANES-1:0] spec_signal_data,
  input  sbk_cplx_t [ LANES-1:0] spec_code_data
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int HDR_DEPTH = 4;
  localparam int HDR_PTR_W = $clog2(HDR_DEPTH);
  localparam int READ_DELAY = 3;
  localparam int LAST_BEAT = FRAME_CYCLES - 1;
  localparam int CHIP_SHIFT = LOG2_NP;
  localparam int ZERO_BEAT = NP / LANES;
  localparam int AMPLITUDE = REPLICA_AMPLITUDE;
  localparam int ONE_CODE = 1;

  typedef struct packed {
    logic first;
    logic last;
    logic killed;
  } beat_flags_t;

  typedef struct packed {
    sbk_cplx_t [LANES-1:0] data;
    beat_flags_t           flags;
  } fifo_entry_t;

  typedef logic [CHIP_ACC_W-1:0] chip_acc_t;

  // frame state
  logic                                                running;
  sbk_feed_frame_t                                     current;
  logic                                                frame_killed;
  logic             [    BEAT_W-1:0]                   beat;
  chip_acc_t        [     LANES-1:0]                   chip_acc;

  // wipe side
  logic                                                wipe_open;
  logic                                                wipe_discard;
  logic                                                wipe_match;
  logic                                                wipe_take;
  logic                                                wipe_drop_first;

  // issue
  logic                                                credit_ok;
  logic                                                source_ok;
  logic                                                issue;
  logic                                                issue_last;
  logic             [  FIFO_PTR_W:0]                   occupancy;

  // read delay line
  logic             [READ_DELAY-1:0]                   delay_valid;
  beat_flags_t      [READ_DELAY-1:0]                   delay_flags;
  sbk_feed_source_e [READ_DELAY-1:0]                   delay_source;
  sbk_cplx_t        [     LANES-1:0]                   wipe_d1;
  sbk_cplx_t        [     LANES-1:0]                   wipe_d2;
  sbk_cplx_t        [     LANES-1:0]                   wipe_d3;
  logic             [           1:0][  LANES-1:0][5:0] chip_offset;
  logic             [           1:0]                   chip_swap;
  logic             [           1:0]                   chip_zero;
  logic             [     LANES-1:0]                   chip_minus;
  logic                                                chip_zero_d3;
  logic             [READ_DELAY-1:0]                   delay_pilot;
  logic             [READ_DELAY-1:0][SHIFT_W-1:0]      delay_shift;

  // product input
  sbk_cplx_t        [     LANES-1:0]                   operand_signal;
  sbk_cplx_t        [     LANES-1:0]                   operand_code;
  logic                                                product_valid;
  sbk_cplx_t        [     LANES-1:0]                   product_data;
  beat_flags_t                                         product_flags;

  // output FIFO and headers
  fifo_entry_t                                         fifo_mem        [FIFO_DEPTH];
  logic             [  FIFO_PTR_W:0]                   fifo_write;
  logic             [  FIFO_PTR_W:0]                   fifo_read;
  fifo_entry_t                                         fifo_head;
  logic                                                fifo_empty;
  logic                                                fifo_pop;
  sbk_frame_hdr_t                                      hdr_mem         [ HDR_DEPTH];
  logic             [   HDR_PTR_W:0]                   hdr_write;
  logic             [   HDR_PTR_W:0]                   hdr_read;

  // ===========================================================================
  // Frame state
  // ===========================================================================

  assign busy       = running;
  assign issue_last = issue && (beat == BEAT_W'(LAST_BEAT));
  assign chip_hold  = running && (current.source == SOURCE_REPLICA);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      frame_killed <= 1'b0;
      beat         <= '0;
    end else begin
      if (start) begin
        running      <= 1'b1;
        frame_killed <= kill.valid && kill_hits(kill.tag, kill.whole_job, frame.hdr.tag);
        beat         <= '0;
      end else begin
        if (issue_last) running <= 1'b0;
        if (issue) beat <= beat + 1'b1;
        if (kill.valid && running && kill_hits(kill.tag, kill.whole_job, current.hdr.tag)) begin
          frame_killed <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      current <= frame;
      for (int l = 0; l < LANES; l++) chip_acc[l] <= chip_acc_t'(l * CHIP_STEP);
    end else if (issue) begin
      for (int l = 0; l < LANES; l++) chip_acc[l] <= chip_acc[l] + chip_acc_t'(LANES * CHIP_STEP);
    end
  end

  // ===========================================================================
  // Wipe frames
  // ===========================================================================

  assign wipe_match = (wipe_frames.hdr.tag == current.hdr.tag)
                   && (wipe_frames.hdr.block == current.hdr.block)
                   && !wipe_frames.hdr.killed;

  assign wipe_take  = wipe_frames.valid && !wipe_discard && running && !frame_killed
                   && (current.source == SOURCE_WIPE) && credit_ok
                   && (wipe_open || (wipe_frames.first && wipe_match));

  // A frame that starts killed, or that is not the one a live wipe frame
  // expects, is left over from killed work and is dropped whole. A killed
  // running frame takes no wipe data, so the frame at the port belongs to a
  // later feed frame and waits for it.
  assign wipe_drop_first = wipe_frames.valid && !wipe_discard && !wipe_open
                        && wipe_frames.first
                        && (wipe_frames.hdr.killed
                         || (running && !frame_killed && (current.source == SOURCE_WIPE)
                             && !wipe_match));

  assign wipe_frames.ready = rst_n && (wipe_discard || wipe_take || wipe_drop_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wipe_open    <= 1'b0;
      wipe_discard <= 1'b0;
    end else begin
      if (wipe_take) wipe_open <= !wipe_frames.last;

      if (wipe_discard && wipe_frames.valid && wipe_frames.last) begin
        wipe_discard <= 1'b0;
      end else if (wipe_drop_first && !wipe_frames.last) begin
        wipe_discard <= 1'b1;
      end

      // Kill of the frame in progress, or of a frame waiting at the port.
      if (kill.valid) begin
        if ((wipe_open || wipe_take) && kill_hits(kill.tag, kill.whole_job, current.hdr.tag)) begin
          wipe_open    <= 1'b0;
          wipe_discard <= !(wipe_take && wipe_frames.last);
        end else if (wipe_frames.valid && wipe_frames.first && !wipe_open && !wipe_take
                     && kill_hits(
                kill.tag, kill.whole_job, wipe_frames.hdr.tag
            )) begin
          wipe_discard <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wipe_take) wipe_d1 <= wipe_frames.data;
    wipe_d2 <= wipe_d1;
    wipe_d3 <= wipe_d2;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  assign credit_ok = occupancy < (FIFO_PTR_W + 1)'(FIFO_DEPTH);

  always_comb begin
    case (current.source)
      SOURCE_WIPE:    source_ok = frame_killed || wipe_take;
      SOURCE_REPLICA: source_ok = chip_idle;
      default:        source_ok = 1'b1;
    endcase
  end

  assign issue = running && credit_ok && source_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + (FIFO_PTR_W + 1)'(issue) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  assign spec_read   = issue && (current.source == SOURCE_PRODUCT) && !frame_killed;
  assign spec_signal = current.signal_buffer;
  assign spec_pilot  = current.pilot;
  assign spec_beat   = beat;

  // Four consecutive samples span at most two chip words, so the even and
  // odd banks are read at once. The second half of a replica frame is zero
  // and reads nothing, because its chip count runs past the set's rows.
  always_comb begin
    logic [CHIP_ACC_W-CHIP_SHIFT-6:0] word;
    logic [          CHIP_ADDR_W-1:0] row;
    logic [          CHIP_ADDR_W-1:0] next_row;
    word          = chip_acc[0][CHIP_ACC_W-1:CHIP_SHIFT+5];
    row           = CHIP_ADDR_W'(word[CHIP_ACC_W-CHIP_SHIFT-6:1]);
    next_row      = (row == CHIP_ADDR_W'(CHIP_ROWS - 1)) ? row : row + 1'b1;
    chip_read     = issue && (current.source == SOURCE_REPLICA) && !frame_killed
                    && (beat < BEAT_W'(ZERO_BEAT));
    chip_row_odd  = current.chip_base + row;
    chip_row_even = current.chip_base + (word[0] ? next_row : row);
  end

  // ===========================================================================
  // Read delay line
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[READ_DELAY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    beat_flags_t flags;
    flags.first  = beat == '0;
    flags.last   = beat == BEAT_W'(LAST_BEAT);
    flags.killed = frame_killed;
    delay_flags  <= {delay_flags[READ_DELAY-2:0], flags};
    delay_source <= {delay_source[READ_DELAY-2:0], current.source};
    delay_pilot  <= {delay_pilot[READ_DELAY-2:0], current.pilot};
    delay_shift  <= {delay_shift[READ_DELAY-2:0], current.shift};
  end

  // chip offsets inside the two-word window
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      chip_offset[0][l] <= chip_acc[l][CHIP_SHIFT+5:CHIP_SHIFT] - {chip_acc[0][CHIP_SHIFT+5], 5'd0};
    end
    chip_offset[1] <= chip_offset[0];
    chip_swap      <= {chip_swap[0], chip_acc[0][CHIP_SHIFT+5]};
    chip_zero      <= {chip_zero[0], beat >= BEAT_W'(ZERO_BEAT)};
  end

  always_ff @(posedge clk) begin
    logic [63:0] window;
    window = chip_swap[1] ? {chip_even, chip_odd} : {chip_odd, chip_even};
    for (int l = 0; l < LANES; l++) chip_minus[l] <= window[chip_offset[1][l]];
    chip_zero_d3 <= chip_zero[1];
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      operand_code[l].re = MANT_W'(ONE_CODE);
      operand_code[l].im = '0;
      case (delay_source[READ_DELAY-1])
        SOURCE_WIPE: begin
          operand_signal[l] = wipe_d3[l];
        end
        SOURCE_REPLICA: begin
          operand_signal[l].re = chip_zero_d3 ? '0
                               : chip_minus[l] ? -MANT_W'(AMPLITUDE) : MANT_W'(AMPLITUDE);
          operand_signal[l].im = '0;
        end
        default: begin
          operand_signal[l] = spec_signal_data[l];
          operand_code[l]   = spec_code_data[l];
        end
      endcase
      if (delay_flags[READ_DELAY-1].killed) operand_signal[l] = '0;
    end
  end

  sbk_xmul_product #(
      .SIDE_W($bits(beat_flags_t))
  ) u_product (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (delay_valid[READ_DELAY-1]),
    .in_signal(operand_signal),
    .in_code  (operand_code),
    .in_pilot (delay_pilot[READ_DELAY-1] && (delay_source[READ_DELAY-1] == SOURCE_PRODUCT)),
    .in_shift ((delay_source[READ_DELAY-1] == SOURCE_PRODUCT) ? delay_shift[READ_DELAY-1] : '0),
    .in_side  (delay_flags[READ_DELAY-1]),
    .out_valid(product_valid),
    .out_data (product_data),
    .out_side (product_flags)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  assign fifo_empty = fifo_write == fifo_read;
  assign fifo_head  = fifo_mem[fifo_read[FIFO_PTR_W-1:0]];
  assign fifo_pop   = fft_in.valid && fft_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
      hdr_write  <= '0;
      hdr_read   <= '0;
    end else begin
      if (product_valid) fifo_write <= fifo_write + 1'b1;
      if (fifo_pop) fifo_read <= fifo_read + 1'b1;
      if (issue && (beat == '0)) hdr_write <= hdr_write + 1'b1;
      if (fifo_pop && fifo_head.flags.last) hdr_read <= hdr_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      fifo_mem[fifo_write[FIFO_PTR_W-1:0]] <= '{data: product_data, flags: product_flags};
    end
    if (issue && (beat == '0)) hdr_mem[hdr_write[HDR_PTR_W-1:0]] <= current.hdr;
  end

  always_comb begin
    fft_in.valid      = !fifo_empty;
    fft_in.data       = fifo_head.data;
    fft_in.first      = fifo_head.flags.first;
    fft_in.last       = fifo_head.flags.last;
    fft_in.overflow   = 1'b0;
    fft_in.hdr        = hdr_mem[hdr_read[HDR_PTR_W-1:0]];
    fft_in.hdr.killed = fifo_head.flags.killed;
  end

endmodule
