// =============================================================================
// tb_fft.sv : FFT unit testbench against the transaction model
// =============================================================================

`timescale 1ns/1ps

module tb_fft;
  import sbk_pkg::*;

  // ===========================================================================
  // Transaction model
  // ===========================================================================

  import "DPI-C" function void sbk_model_init(int log2_n);
  import "DPI-C" function void sbk_model_fft_in(int index, int re, int im);
  import "DPI-C" function int  sbk_model_fft_run(int inverse, int sched);
  import "DPI-C" function int  sbk_model_fft_out_re(int index);
  import "DPI-C" function int  sbk_model_fft_out_im(int index);

  localparam int BEATS       = N / LANES;

  // The output is held off for up to 400 cycles, longer than 40 frames of
  // the 16-point layout size, so the watchdog counts at least 16 beats.
  localparam int WATCH_BEATS = (BEATS < 16) ? 16 : BEATS;
  localparam int WATCHDOG    = 40 * WATCH_BEATS;
  localparam int MANT_LIMIT  = 131071;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.833 clk = ~clk;

  sbk_frame_if in_frames ();
  sbk_frame_if out_frames ();

  sbk_fft dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_frames (in_frames),
    .out_frames(out_frames)
  );

  // ===========================================================================
  // Run settings
  // ===========================================================================

  int    frame_total   = 12;
  int    stall_percent = 30;
  int    gap_percent   = 5;
  int    reset_frame   = -1;
  bit    lone_sum      = 1'b0;
  bit    round_trip    = 1'b0;
  string dump_name     = "";
  int    dump_file     = 0;
  int    errors        = 0;
  real   worst_rms     = 0.0;

  function automatic int popcount(logic [FFT_STAGES-1:0] value);
    int count = 0;
    for (int s = 0; s < FFT_STAGES; s++) count += value[s];
    return count;
  endfunction

  function automatic int clip(int value);
    if (value > MANT_LIMIT) return MANT_LIMIT;
    if (value < -MANT_LIMIT - 1) return -MANT_LIMIT - 1;
    return value;
  endfunction

  // ===========================================================================
  // Round-trip error bound
  // ===========================================================================

  // same bound as dv/model/check_model.py
  localparam real SQRT2 = 1.41421356237309504880;
  localparam real GAMMA = 1.0 + SQRT2 / 2.0 / 65536.0;

  // radix-2^2 twiddle stages
  function automatic bit twiddle_stage(int s);
    for (int q = 0; 2 * q + 1 < LOG2_N; q++) begin
      if ((N >> (2 * q)) > 4 && s == 2 * q + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int twiddle_count();
    int count = 0;
    for (int s = 0; s < LOG2_N; s++) count += twiddle_stage(s);
    return count;
  endfunction

  // rms error bound of one pass
  function automatic real rms_bound(logic [FFT_STAGES-1:0] sched);
    real rms = 0.0;
    for (int s = 0; s < LOG2_N; s++) begin
      real eps;
      real gain;
      eps = 0.0;
      gain = 1.0;
      if (sched[s]) eps += SQRT2 / 2.0;
      if (twiddle_stage(s)) eps += SQRT2 / 2.0 + 2.0;
      for (int t = s + 1; t < LOG2_N; t++) gain *= sched[t] ? $sqrt(0.5) : SQRT2;
      rms += eps * gain;
    end
    return rms * (GAMMA ** twiddle_count());
  endfunction

  // output LSB at exponent popcount(fwd) + popcount(inv)
  function automatic real round_trip_bound(logic [FFT_STAGES-1:0] fwd, logic [FFT_STAGES-1:0] inv);
    return (GAMMA ** twiddle_count()) * rms_bound(fwd) * $sqrt(real'(N)) / real'(2 ** popcount(inv))
           + rms_bound(inv);
  endfunction

  // ===========================================================================
  // Cover points
  // ===========================================================================

  covergroup frame_cover with function sample(bit inverse, int schedule, bit overflow, bit killed);
    direction : coverpoint inverse;
    scaling   : coverpoint schedule {
      bins forward_nominal = {0};
      bins inverse_nominal = {1};
      bins safe            = {2};
      bins other           = {3};
    }
    saturated : coverpoint overflow;
    dropped   : coverpoint killed;
    direction_saturated : cross direction, saturated;
  endgroup

  frame_cover frames_seen = new();

  function automatic int schedule_class(logic [FFT_STAGES-1:0] sched);
    if (sched == SCHED_FWD_NOMINAL) return 0;
    if (sched == SCHED_INV_NOMINAL) return 1;
    if (sched == SCHED_SAFE) return 2;
    return 3;
  endfunction

  // ===========================================================================
  // Frame
  // ===========================================================================

  class fft_frame;
    int             id;
    string          shape;
    sbk_frame_hdr_t hdr;
    bit             drain;
    bit             needs_overflow;
    bit             forbid_overflow;
    int             in_re[];
    int             in_im[];
    int             expect_re[];
    int             expect_im[];
    bit             expect_overflow;
    int             got_re[];
    int             got_im[];

    function new(int id);
      this.id = id;
      in_re = new[N];
      in_im = new[N];
      got_re = new[N];
      got_im = new[N];
    endfunction

    // expected output from the model, natural order
    function void predict();
      int overflow;
      for (int e = 0; e < N; e++) sbk_model_fft_in(e, in_re[e], in_im[e]);
      overflow = sbk_model_fft_run(int'(hdr.inverse), int'(hdr.sched));
      expect_overflow = overflow[0];
      expect_re = new[N];
      expect_im = new[N];
      for (int e = 0; e < N; e++) begin
        expect_re[e] = sbk_model_fft_out_re(e);
        expect_im[e] = sbk_model_fft_out_im(e);
      end
    endfunction

    function sbk_frame_hdr_t out_hdr();
      sbk_frame_hdr_t result = hdr;
      result.exponent = hdr.exponent + EXP_W'(popcount(hdr.sched));
      return result;
    endfunction
  endclass

  // ===========================================================================
  // Frame generator
  // ===========================================================================

  class frame_generator;
    int next_id;

    function int rand_range(int low, int high);
      return low + int'($urandom_range(0, high - low));
    endfunction

    function void fill_noise(fft_frame frame, int amplitude);
      for (int e = 0; e < N; e++) begin
        frame.in_re[e] = rand_range(-amplitude, amplitude);
        frame.in_im[e] = rand_range(-amplitude, amplitude);
      end
    endfunction

    function void fill_tone(fft_frame frame, int amplitude, int bin);
      real angle;
      for (int e = 0; e < N; e++) begin
        angle = 2.0 * 3.14159265358979323846 * real'((bin * e) % N) / real'(N);
        frame.in_re[e] = int'($rtoi(amplitude * $cos(angle) + (($cos(angle) >= 0) ? 0.5 : -0.5)));
        frame.in_im[e] = int'($rtoi(amplitude * $sin(angle) + (($sin(angle) >= 0) ? 0.5 : -0.5)));
      end
    endfunction

    // replica-like frame: +/-65536 on I over the first half
    function void fill_replica(fft_frame frame);
      for (int e = 0; e < N; e++) begin
        frame.in_re[e] = (e < NP) ? ($urandom_range(0, 1) ? REPLICA_AMPLITUDE : -REPLICA_AMPLITUDE) : 0;
        frame.in_im[e] = 0;
      end
    endfunction

    // corner values that reach every saturation path
    function void fill_extreme(fft_frame frame);
      int corner[4] = '{-MANT_LIMIT - 1, MANT_LIMIT, -MANT_LIMIT, 0};
      for (int e = 0; e < N; e++) begin
        frame.in_re[e] = $urandom_range(0, 3) == 0 ? rand_range(-MANT_LIMIT - 1, MANT_LIMIT) : corner[$urandom_range(0, 3)];
        frame.in_im[e] = $urandom_range(0, 3) == 0 ? rand_range(-MANT_LIMIT - 1, MANT_LIMIT) : corner[$urandom_range(0, 3)];
      end
    endfunction

    // x[i] = x[i+N/2] at one full-scale corner on one component, zero
    // elsewhere: stage 0 unscaled saturates that one sum component alone,
    // later stages halve and stay in range
    function void fill_lone_sum(fft_frame frame, bit imaginary);
      int pair = rand_range(0, N / 2 - 1);
      int value = $urandom_range(0, 1) ? MANT_LIMIT : -MANT_LIMIT - 1;
      for (int e = 0; e < N; e++) begin
        frame.in_re[e] = 0;
        frame.in_im[e] = 0;
      end
      if (imaginary) begin
        frame.in_im[pair] = value;
        frame.in_im[pair + N / 2] = value;
      end else begin
        frame.in_re[pair] = value;
        frame.in_re[pair + N / 2] = value;
      end
    endfunction

    // forward half of a round trip
    function fft_frame make_forward();
      fft_frame frame = new(next_id++);
      frame.hdr = '0;
      frame.hdr.tag.ctx = CTX_W'($urandom);
      frame.hdr.tag.job = JOB_W'($urandom);
      frame.hdr.block = K_W'($urandom_range(0, K_MAX - 1));
      frame.hdr.exponent = EXP_W'($urandom_range(0, 40));
      frame.hdr.kind = FRAME_SIGNAL;
      frame.hdr.sched = SCHED_FWD_NOMINAL;
      frame.shape = "round trip forward nominal";
      frame.forbid_overflow = 1'b1;
      fill_noise(frame, 4096);
      frame.predict();
      return frame;
    endfunction

    // inverse half: the forward output, natural order
    function fft_frame make_inverse(fft_frame forward);
      fft_frame frame = new(next_id++);
      frame.hdr = forward.out_hdr();
      frame.hdr.kind = FRAME_INV_D;
      frame.hdr.inverse = 1'b1;
      frame.hdr.sched = SCHED_INV_NOMINAL;
      frame.shape = "round trip inverse nominal";
      frame.forbid_overflow = 1'b1;
      for (int e = 0; e < N; e++) begin
        frame.in_re[e] = forward.got_re[e];
        frame.in_im[e] = forward.got_im[e];
      end
      frame.predict();
      return frame;
    endfunction

    function fft_frame make(int shape_index);
      fft_frame frame = new(next_id++);
      frame.hdr = '0;
      frame.hdr.tag.ctx = CTX_W'($urandom);
      frame.hdr.tag.job = JOB_W'($urandom);
      frame.hdr.tag.bin = BIN_W'($urandom);
      frame.hdr.tag.noise = 1'($urandom);
      frame.hdr.block = K_W'($urandom_range(0, K_MAX - 1));
      frame.hdr.exponent = EXP_W'($urandom_range(0, 40));
      frame.hdr.killed = ($urandom_range(0, 9) == 0);

      case (shape_index)
        0: begin
          frame.shape = "noise forward safe";
          frame.hdr.kind = FRAME_SIGNAL;
          frame.hdr.sched = SCHED_SAFE;
          fill_noise(frame, REPLICA_AMPLITUDE);
        end
        1: begin
          frame.shape = "noise inverse safe";
          frame.hdr.kind = FRAME_INV_D;
          frame.hdr.inverse = 1'b1;
          frame.hdr.sched = SCHED_SAFE;
          fill_noise(frame, REPLICA_AMPLITUDE);
        end
        2: begin
          frame.shape = "noise forward nominal";
          frame.hdr.kind = FRAME_SIGNAL;
          frame.hdr.sched = SCHED_FWD_NOMINAL;
          fill_noise(frame, rand_range(256, 4096));
        end
        3: begin
          frame.shape = "noise inverse nominal";
          frame.hdr.kind = FRAME_INV_P;
          frame.hdr.inverse = 1'b1;
          frame.hdr.sched = SCHED_INV_NOMINAL;
          fill_noise(frame, rand_range(1024, 16384));
        end
        4: begin
          frame.shape = "strong tone forward nominal";
          frame.hdr.kind = FRAME_SIGNAL;
          frame.hdr.sched = SCHED_FWD_NOMINAL;
          // Below 64 points the nominal schedule absorbs the tone's gain
          frame.needs_overflow = (N >= 64);
          fill_tone(frame, 60000, rand_range(1, N - 1));
        end
        5: begin
          frame.shape = "replica forward safe";
          frame.hdr.kind = $urandom_range(0, 1) ? FRAME_REPLICA_D : FRAME_REPLICA_P;
          frame.hdr.sched = SCHED_SAFE;
          fill_replica(frame);
        end
        6: begin
          frame.shape = "extreme values random schedule";
          frame.hdr.kind = FRAME_INV_D;
          frame.hdr.inverse = 1'($urandom);
          frame.hdr.sched = FFT_STAGES'($urandom);
          fill_extreme(frame);
        end
        7: begin
          frame.shape = "tone inverse random schedule";
          frame.hdr.kind = FRAME_INV_P;
          frame.hdr.inverse = 1'b1;
          frame.hdr.sched = FFT_STAGES'($urandom);
          fill_tone(frame, rand_range(100, 65536), rand_range(0, N - 1));
        end
        20, 21: begin
          frame.shape = shape_index == 20 ? "lone real sum saturation" : "lone imaginary sum saturation";
          frame.hdr.kind = FRAME_INV_D;
          frame.hdr.inverse = 1'($urandom);
          frame.hdr.sched = SCHED_SAFE & ~FFT_STAGES'(1);
          frame.needs_overflow = 1'b1;
          fill_lone_sum(frame, shape_index == 21);
        end
        default: begin
          frame.shape = "noise random direction and schedule";
          frame.hdr.kind = FRAME_SIGNAL;
          frame.hdr.inverse = 1'($urandom);
          frame.hdr.kind = frame.hdr.inverse ? FRAME_INV_D : FRAME_SIGNAL;
          frame.hdr.sched = FFT_STAGES'($urandom);
          fill_noise(frame, rand_range(16, 65536 >> ((FFT_STAGES - popcount(frame.hdr.sched) + 1) / 2)));
        end
      endcase
      frame.predict();
      return frame;
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class scoreboard;
    fft_frame pending[$];
    int       received;
    int       lost;
    int       overflow_seen;
    int       mismatches;

    function void expect_frame(fft_frame frame);
      pending.push_back(frame);
    endfunction

    // frames inside the FFT at a reset never leave it
    function void flush();
      lost += pending.size();
      pending.delete();
    endfunction

    function void report(string message);
      errors++;
      if (errors <= 20) $error("%s", message);
    endfunction

    function void check_beat(int beat, sbk_cplx_t [LANES-1:0] data, sbk_frame_hdr_t hdr,
                             logic first, logic last, logic overflow);
      fft_frame frame;
      sbk_frame_hdr_t want;
      if (pending.size() == 0) begin
        report($sformatf("output beat %0d with no frame outstanding", beat));
        return;
      end
      frame = pending[0];
      want = frame.out_hdr();

      if (hdr !== want) begin
        report($sformatf("frame %0d beat %0d: header %h, expected %h", frame.id, beat, hdr, want));
      end
      if (first !== (beat == 0) || last !== (beat == BEATS - 1)) begin
        report($sformatf("frame %0d beat %0d: first %b last %b", frame.id, beat, first, last));
      end

      for (int l = 0; l < LANES; l++) begin
        int element = int'(bitrev(LOG2_N'(LANES * beat + l)));
        int re = int'(data[l].re);
        int im = int'(data[l].im);
        frame.got_re[element] = re;
        frame.got_im[element] = im;
        if (re != frame.expect_re[element] || im != frame.expect_im[element]) begin
          mismatches++;
          report($sformatf("frame %0d (%s, inverse %0b, sched %h) beat %0d lane %0d element %0d: got (%0d, %0d), expected (%0d, %0d)",
                           frame.id, frame.shape, frame.hdr.inverse, frame.hdr.sched, beat, l,
                           element, re, im, frame.expect_re[element], frame.expect_im[element]));
        end
      end

      if (beat == BEATS - 1) begin
        if (overflow !== frame.expect_overflow) begin
          report($sformatf("frame %0d (%s): overflow %b, expected %b", frame.id, frame.shape,
                           overflow, frame.expect_overflow));
        end
        if (frame.forbid_overflow && (overflow !== 1'b0 || frame.expect_overflow)) begin
          report($sformatf("frame %0d (%s): overflow %b, model %b, none allowed", frame.id,
                           frame.shape, overflow, frame.expect_overflow));
        end
        if (frame.needs_overflow && !frame.expect_overflow) begin
          report($sformatf("frame %0d (%s): the model raised no overflow", frame.id, frame.shape));
        end
        overflow_seen += (overflow === 1'b1);
        frames_seen.sample(frame.hdr.inverse, schedule_class(frame.hdr.sched), frame.expect_overflow,
                           frame.hdr.killed);
        dump(frame);
        void'(pending.pop_front());
        received++;
      end
    endfunction

    function void dump(fft_frame frame);
      if (dump_file == 0) return;
      $fdisplay(dump_file, "frame %0d %0d %0d %0d %0d %0d", frame.id, frame.hdr.inverse,
                frame.hdr.sched, frame.hdr.exponent, frame.out_hdr().exponent,
                frame.expect_overflow);
      for (int e = 0; e < N; e++) $fdisplay(dump_file, "%0d %0d %0d %0d", frame.in_re[e],
                                            frame.in_im[e], frame.got_re[e], frame.got_im[e]);
    endfunction
  endclass

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================

  class frame_driver;
    virtual sbk_frame_if bus;
    scoreboard           board;

    function new(virtual sbk_frame_if bus, scoreboard board);
      this.bus = bus;
      this.board = board;
    endfunction

    task idle();
      bus.valid <= 1'b0;
      bus.first <= 1'b0;
      bus.last <= 1'b0;
      bus.overflow <= 1'b0;
    endtask

    task send(fft_frame frame, int beats = BEATS);
      board.expect_frame(frame);
      for (int beat = 0; beat < beats; beat++) begin
        sbk_cplx_t [LANES-1:0] data;
        while ($urandom_range(0, 99) < gap_percent) begin
          idle();
          @(posedge clk);
        end
        for (int l = 0; l < LANES; l++) begin
          data[l].re = MANT_W'(frame.in_re[LANES * beat + l]);
          data[l].im = MANT_W'(frame.in_im[LANES * beat + l]);
        end
        bus.valid <= 1'b1;
        bus.data <= data;
        bus.hdr <= frame.hdr;
        bus.first <= (beat == 0);
        bus.last <= (beat == BEATS - 1);
        bus.overflow <= 1'b0;
        do @(posedge clk); while (!bus.ready);
      end
      idle();
    endtask
  endclass

  class frame_monitor;
    virtual sbk_frame_if bus;
    scoreboard           board;
    int                  beat;
    int                  quiet;

    function new(virtual sbk_frame_if bus, scoreboard board);
      this.bus = bus;
      this.board = board;
    endfunction

    task run();
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          beat = 0;
          continue;
        end
        if (bus.valid && bus.ready) begin
          board.check_beat(beat, bus.data, bus.hdr, bus.first, bus.last, bus.overflow);
          beat = (beat + 1) % BEATS;
          quiet = 0;
        end else begin
          quiet++;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Output backpressure
  // ===========================================================================

  initial begin
    out_frames.ready = 1'b0;
    forever begin
      @(posedge clk);
      if ($urandom_range(0, 999) < 3) begin
        out_frames.ready <= 1'b0;
        repeat ($urandom_range(50, 400)) @(posedge clk);
      end
      out_frames.ready <= ($urandom_range(0, 99) >= stall_percent);
    end
  end

  // ===========================================================================
  // Output stream rules
  // ===========================================================================

  property held_while_stalled;
    @(posedge clk) disable iff (!rst_n)
      out_frames.valid && !out_frames.ready |=>
        out_frames.valid && $stable(out_frames.data) && $stable(out_frames.hdr) &&
        $stable(out_frames.first) && $stable(out_frames.last);
  endproperty

  assert property (held_while_stalled)
    else $error("output payload changed while stalled");

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  scoreboard      board;
  frame_generator generator;
  frame_driver    driver;
  frame_monitor   monitor;

  // reset in the middle of a frame, then traffic from the first cycle after it
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    driver.idle();
    @(posedge clk);
    board.flush();
    repeat (8) begin
      @(posedge clk);
      if (in_frames.ready !== 1'b0) begin
        errors++;
        $error("input ready is %b during reset", in_frames.ready);
      end
    end
    rst_n <= 1'b1;
  endtask

  // forward, inverse, then rms of y - N x / 2^e
  task automatic run_round_trip(int index, real bound);
    fft_frame forward;
    fft_frame inverse;
    int       exponent;
    real      scale;
    real      sum = 0.0;
    real      rms;

    forward = generator.make_forward();
    driver.send(forward);
    wait_drained(board.received + 1, "round trip forward");
    inverse = generator.make_inverse(forward);
    driver.send(inverse);
    wait_drained(board.received + 1, "round trip inverse");

    exponent = popcount(SCHED_FWD_NOMINAL) + popcount(SCHED_INV_NOMINAL);
    scale = real'(N) / real'(2 ** exponent);
    for (int e = 0; e < N; e++) begin
      real dre;
      real dim;
      dre = real'(inverse.got_re[e]) - scale * real'(forward.in_re[e]);
      dim = real'(inverse.got_im[e]) - scale * real'(forward.in_im[e]);
      sum += dre * dre + dim * dim;
    end
    rms = $sqrt(sum / real'(N));
    if (rms > worst_rms) worst_rms = rms;
    $display("round trip %0d: exponent %0d, rms error %0.3f, bound %0.3f output LSB",
             index, exponent, rms, bound);
    if (!(rms <= bound)) begin
      errors++;
      $error("round trip %0d: rms error %0.3f exceeds bound %0.3f", index, rms, bound);
    end
  endtask

  task automatic wait_drained(int count, string reason);
    int waited = 0;
    while (board.received < count && waited < WATCHDOG) begin
      @(posedge clk);
      waited++;
    end
    if (board.received < count) begin
      errors++;
      $error("%s: %0d of %0d frames left the FFT after %0d cycles", reason, board.received,
             count, waited);
    end
  endtask

  initial begin
    void'($value$plusargs("frames=%d", frame_total));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("reset_at=%d", reset_frame));
    lone_sum = $test$plusargs("lone_sum");
    round_trip = $test$plusargs("round_trip");
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) $fatal(1, "cannot open %s", dump_name);
    end

    sbk_model_init(LOG2_N);
    board = new();
    generator = new();
    driver = new(in_frames, board);
    monitor = new(out_frames, board);

    rst_n = 1'b0;
    driver.idle();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    fork
      monitor.run();
    join_none

    // each round trip is two frames
    if (round_trip) begin
      real bound;
      bound = round_trip_bound(SCHED_FWD_NOMINAL, SCHED_INV_NOMINAL);
      for (int r = 0; r < frame_total; r++) run_round_trip(r, bound);
      frame_total *= 2;
      $display("round trip: %0d frames, worst rms error %0.3f, bound %0.3f output LSB",
               frame_total / 2, worst_rms, bound);
    end

    // first frame starts in the first cycle after reset
    for (int f = 0; f < frame_total && !round_trip; f++) begin
      fft_frame frame;
      if (lone_sum) frame = generator.make(20 + f % 2);
      else frame = generator.make(f < 8 ? f : 8 + int'($urandom_range(0, 2)));
      if (f == reset_frame) begin
        driver.send(frame, BEATS / 2);
        reset_in_traffic();
        continue;
      end
      driver.send(frame);

      // frame 3 drains alone before the test goes on
      if (f == 3) wait_drained(f + 1 - board.lost, "mid-test drain");
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 64)) @(posedge clk);
    end

    // the last frame drains without a following one
    wait_drained(frame_total - board.lost, "final drain");
    repeat (BEATS / 4) @(posedge clk);
    if (board.pending.size() != 0 || monitor.beat != 0) begin
      errors++;
      $error("unexpected output after the last frame");
    end

    if (dump_file != 0) $fclose(dump_file);
    $display("tb_fft: N=%0d, %0d frames, %0d with overflow, %0d lost to reset, %0d element mismatches",
             N, board.received, board.overflow_seen, board.lost, board.mismatches);
    if (reset_frame >= 0 && board.lost == 0) begin
      errors++;
      $error("the reset in traffic found no frame inside the FFT");
    end
    if (errors == 0 && board.received + board.lost == frame_total) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    int last_count;
    int still;
    forever begin
      repeat (WATCH_BEATS) @(posedge clk);
      if (board != null && board.pending.size() != 0 && board.received == last_count) still++;
      else still = 0;
      if (board != null) last_count = board.received;
      if (still > 40) $fatal(1, "no frame has left the FFT for %0d cycles", WATCHDOG);
    end
  end

endmodule
