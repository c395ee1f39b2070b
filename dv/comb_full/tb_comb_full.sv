// =============================================================================
// tb_comb_full.sv : full-code-space combiner path against its reference
// =============================================================================

`timescale 1ns/1ps

module tb_comb_full;
  import sbk_pkg::*;

  import "DPI-C" function void         sbk_model_init(int log2_n);
  import "DPI-C" function void         sbk_model_full_begin(int k, int lags);
  import "DPI-C" function void         sbk_model_full_lag(int n, int re, int im);
  import "DPI-C" function void         sbk_model_full_frame(int exponent);
  import "DPI-C" function int unsigned sbk_model_full_stat(int n);

  localparam int WATCHDOG   = 200000;
  localparam int BEATS      = N / LANES;
  localparam int BEAT_W     = LOG2_N - 2;
  localparam int ALIGN_MAX  = 19;
  localparam int SUM_BITS   = 36;
  localparam int KILL_AT_HEADER = -2;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.833 clk = ~clk;

  sbk_plane_if  planes ();
  sbk_result_if results ();
  sbk_kill_if   kill ();

  sbk_comb dut (
    .clk    (clk),
    .rst_n  (rst_n),
    .planes (planes),
    .results(results),
    .kill   (kill)
  );

  // ===========================================================================
  // Run settings
  // ===========================================================================

  int     gap_percent   = 10;
  int     stall_percent = 20;
  int     errors        = 0;
  longint cycle         = 0;
  longint progress      = 0;

  always @(posedge clk) begin
    cycle++;
    if (planes.wr_ready && |planes.wr_valid || results.valid && results.ready) progress = cycle;
    if (rst_n && cycle - progress > WATCHDOG) $fatal(1, "no write or result for %0d cycles", WATCHDOG);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $error("%s", message);
  endfunction

  // ===========================================================================
  // Reference, written from the datapath specification
  // ===========================================================================

  function automatic int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic logic [31:0] to_float(longint unsigned value, int exponent);
    int length;
    longint unsigned mantissa;
    int e;
    if (value == 0) return 32'h0;
    length   = bit_length(value);
    mantissa = (length >= 24) ? value >> (length - 24) : value << (24 - length);
    e        = exponent + length - 24 + 64;
    if (e > 255) return 32'hFFFF_FFFF;
    if (e < 1) return 32'h0;
    return {8'(e), 24'(mantissa)};
  endfunction

  function automatic longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint unsigned drop_round(longint unsigned value, int shift);
    if (shift >= 62) return 0;
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >> shift;
  endfunction

  function automatic logic [LOG2_N-1:0] bitrev_beat(int beat);
    logic [BEAT_W-1:0] value;
    logic [BEAT_W-1:0] reversed;
    value = BEAT_W'(beat);
    for (int b = 0; b < BEAT_W; b++) reversed[b] = value[BEAT_W-1-b];
    return LOG2_N'(reversed);
  endfunction

  // ===========================================================================
  // Bins
  // ===========================================================================

  typedef struct {
    sbk_tag_t tag;
    int       k;
    int       blocks;
    bit       both;
    int       kill_frame;   // frame in which the bin is killed, -1 for none,
                            // or KILL_AT_HEADER
    int       strong_frame; // frame with a large exponent, or -1
  } bin_t;

  int                 model_checked;
  int                 frame_exp  [$];
  int                 frame_block[$];
  int                 frame_re   [$][];
  int                 frame_im   [$][];
  logic        [31:0] expected   [$];
  bit                 overflow;

  function automatic void build_frames(bin_t bin);
    int frames;
    int base_exp;
    frame_exp.delete();
    frame_block.delete();
    frame_re.delete();
    frame_im.delete();
    frames   = bin.both ? 2 * bin.blocks : bin.blocks;
    base_exp = $urandom_range(8, 40);
    for (int f = 0; f < frames; f++) begin
      int re[];
      int im[];
      int bits;
      re   = new[NP];
      im   = new[NP];
      bits = $urandom_range(2, 18);
      for (int n = 0; n < NP; n++) begin
        int limit;
        limit = (bits == 18) ? 131071 : (1 << (bits - 1));
        re[n] = $urandom_range(0, 2 * limit) - limit;
        im[n] = $urandom_range(0, 2 * limit) - limit;
        if ((bits == 18) && ($urandom_range(0, 99) == 0)) re[n] = -131072;
      end
      frame_re.push_back(re);
      frame_im.push_back(im);
      frame_block.push_back(bin.both ? f / 2 : f);
      if (f == bin.strong_frame) frame_exp.push_back(base_exp + $urandom_range(12, 30));
      else frame_exp.push_back(base_exp + $urandom_range(0, 3));
    end
  endfunction

  // Running sums of section 13 over every frame, then F(M, X) in FFT order
  function automatic void reference(bin_t bin);
    longint unsigned sums[];
    int re0[];
    int im0[];
    int e0;
    int running;
    bit first;
    sums    = new[NP];
    running = 0;
    first   = 1;
    e0      = 0;
    foreach (frame_exp[f]) begin
      int e;
      int t;
      int g;
      int target;
      int d;
      int c;
      e = frame_exp[f];
      if ((bin.k == 2) && (frame_block[f] % 2 == 0)) begin
        re0 = frame_re[f];
        im0 = frame_im[f];
        e0  = e;
        continue;
      end
      g = (bin.k == 2) ? 7 : 5;
      if (bin.k == 2) t = 2 * ((e0 > e) ? e0 : e);
      else t = 2 * e;
      target  = t + g;
      if (!first && (running > target)) target = running;
      d = target - running;
      c = target - t;
      for (int n = 0; n < NP; n++) begin
        longint unsigned v;
        if (bin.k == 2) begin
          int big;
          int s0;
          int s1;
          longint a0r, a0i, a1r, a1i;
          longint unsigned plus, minus;
          big = (e0 > e) ? e0 : e;
          s0  = (big - e0 > ALIGN_MAX) ? ALIGN_MAX : big - e0;
          s1  = (big - e > ALIGN_MAX) ? ALIGN_MAX : big - e;
          a0r = round_shift(re0[n], s0);
          a0i = round_shift(im0[n], s0);
          a1r = round_shift(frame_re[f][n], s1);
          a1i = round_shift(frame_im[f][n], s1);
          plus  = (a0r + a1r) * (a0r + a1r) + (a0i + a1i) * (a0i + a1i);
          minus = (a0r - a1r) * (a0r - a1r) + (a0i - a1i) * (a0i - a1i);
          v = (plus > minus) ? plus : minus;
        end else begin
          v = longint'(frame_re[f][n]) * frame_re[f][n] + longint'(frame_im[f][n]) * frame_im[f][n];
        end
        if (first || (d >= SUM_BITS)) sums[n] = 0;
        else sums[n] = drop_round(sums[n], d);
        sums[n] += drop_round(v, c);
        if (sums[n] >= (longint'(1) << SUM_BITS)) fail($sformatf("reference sum of lag %0d overflows", n));
      end
      running = target;
      first   = 0;
    end
    expected.delete();
    for (int beat = 0; beat < BEATS; beat++) begin
      int lag;
      lag = int'(bitrev_beat(beat));
      expected.push_back(to_float(sums[lag], running));
      expected.push_back(to_float(sums[lag + NP / 2], running));
    end
    against_model(bin, sums, running);
  endfunction

  // the same frames through the transaction model
  function automatic void against_model(bin_t bin, longint unsigned sums[], int running);
    int wrong = 0;
    sbk_model_full_begin(bin.k, NP);
    foreach (frame_exp[f]) begin
      for (int n = 0; n < NP; n++) sbk_model_full_lag(n, frame_re[f][n], frame_im[f][n]);
      sbk_model_full_frame(frame_exp[f]);
    end
    for (int n = 0; n < NP; n++) begin
      if (sbk_model_full_stat(n) != to_float(sums[n], running)) begin
        wrong++;
        if (wrong <= 3) fail($sformatf("lag %0d: model statistic 0x%08x, reference 0x%08x", n,
                                       sbk_model_full_stat(n), to_float(sums[n], running)));
      end
    end
    model_checked++;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  typedef enum {
    WAIT_HEADER,
    WAIT_WRITE,
    WAIT_END,
    WAIT_READ_ALL
  } wait_e;

  function automatic logic ready_of(wait_e which);
    case (which)
      WAIT_HEADER: return planes.hdr_ready;
      WAIT_WRITE:  return planes.wr_ready;
      WAIT_END:    return planes.end_ready;
      default:     return planes.read_all;
    endcase
  endfunction

  // The driver changes its outputs just after a falling edge with blocking
  // assignments and samples ready a little later, so that every simulator
  // sees the handshake that the design takes at the next rising edge. Each
  // task starts and ends just after a falling edge.
  localparam realtime SETTLE = 0.2ns;

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_ready(wait_e which);
    logic ready;
    do begin
      #(SETTLE);
      ready = ready_of(which);
      next_cycle();
    end while (!ready);
  endtask

  task automatic wait_read_all();
    #(SETTLE);
    while (!planes.read_all) begin
      next_cycle();
      #(SETTLE);
    end
  endtask

  task automatic send_header(bin_t bin);
    sbk_bin_hdr_t hdr;
    // the sequencer holds every full-code-space header until read_all
    wait_read_all();
    hdr        = '0;
    hdr.tag    = bin.tag;
    hdr.mode   = MODE_FULL;
    hdr.k      = K_W'(bin.k);
    hdr.blocks = K_W'(bin.blocks);
    hdr.both   = bin.both;
    hdr.log2_w = 4'(LOG2_NP);
    planes.hdr       = hdr;
    planes.hdr_valid = 1'b1;
    // the kill meets the header in the cycle in which it is taken
    if (bin.kill_frame == KILL_AT_HEADER) begin
      kill.valid     = 1'b1;
      kill.tag       = bin.tag;
      kill.whole_job = 1'b0;
    end
    wait_ready(WAIT_HEADER);
    planes.hdr_valid = 1'b0;
    kill.valid       = 1'b0;
  endtask

  task automatic send_frame(bin_t bin, int f, bit final_frame, output bit killed);
    killed = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      int lag;
      while ($urandom_range(0, 99) < gap_percent) begin
        planes.wr_valid = '0;
        next_cycle();
      end
      if ((f == bin.kill_frame) && (beat == BEATS / 3)) begin
        planes.wr_valid = '0;
        kill.valid      = 1'b1;
        kill.tag        = bin.tag;
        kill.whole_job  = 1'b0;
        next_cycle();
        kill.valid = 1'b0;
        killed = 1;
        return;
      end
      lag = int'(bitrev_beat(beat));
      planes.wr_valid       = 2'b11;
      planes.wr_plane       = '{default: PLANE_IDX_W'(frame_block[f])};
      planes.wr_index[0]    = PHASE_W'(lag);
      planes.wr_index[1]    = PHASE_W'(lag + NP / 2);
      planes.wr_data[0].re  = MANT_W'(frame_re[f][lag]);
      planes.wr_data[0].im  = MANT_W'(frame_im[f][lag]);
      planes.wr_data[1].re  = MANT_W'(frame_re[f][lag+NP/2]);
      planes.wr_data[1].im  = MANT_W'(frame_im[f][lag+NP/2]);
      planes.wr_final       = {2{final_frame}};
      planes.wr_exponent    = EXP_W'(frame_exp[f]);
      planes.wr_block       = K_W'(frame_block[f]);
      planes.wr_first       = (beat == 0);
      wait_ready(WAIT_WRITE);
    end
    planes.wr_valid = '0;
  endtask

  task automatic send_end(bin_t bin, bit killed);
    planes.end_valid    = 1'b1;
    planes.end_tag      = bin.tag;
    planes.end_overflow = overflow && !killed;
    planes.end_killed   = killed;
    wait_ready(WAIT_END);
    planes.end_valid = 1'b0;
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  sbk_tag_t current_tag;
  bit       current_live;
  int       phases_seen;
  int       ends_seen;
  int       hyp_expected;
  int       acc_expected;

  initial begin
    results.ready = 1'b0;
    forever begin
      @(negedge clk);
      results.ready = ($urandom_range(0, 99) >= stall_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && results.valid && results.ready) begin
      sbk_result_t r;
      r = results.result;
      if (!current_live || (r.tag != current_tag)) begin
        fail($sformatf("result for tag %p outside an open bin", r.tag));
      end else if (r.kind == RESULT_PHASE) begin
        int index;
        index = phases_seen;
        if (index >= expected.size()) begin
          fail("more phase results than lags");
        end else begin
          logic [PHASE_W-1:0] lag;
          lag = (index % 2 == 0) ? PHASE_W'(bitrev_beat(index / 2))
                                 : PHASE_W'(bitrev_beat(index / 2)) + PHASE_W'(NP / 2);
          if (r.phase != lag) fail($sformatf("result %0d has phase %0d, expected %0d", index, r.phase, lag));
          if (r.stat != expected[index]) begin
            fail($sformatf("phase %0d statistic 0x%08x, expected 0x%08x", lag, r.stat, expected[index]));
          end
          if (r.combination != '0) fail($sformatf("phase %0d combination is not zero", lag));
        end
        phases_seen++;
      end else if (r.kind == RESULT_BIN_END) begin
        if (phases_seen != NP) fail($sformatf("bin end after %0d of %0d phases", phases_seen, NP));
        if (r.hypotheses != 32'(hyp_expected)) fail($sformatf("hypotheses %0d, expected %0d", r.hypotheses, hyp_expected));
        if (r.accesses != 32'(acc_expected)) fail($sformatf("accesses %0d, expected %0d", r.accesses, acc_expected));
        if (r.overflow != overflow) fail("bin end overflow flag differs");
        ends_seen++;
      end else begin
        fail("unexpected result kind");
      end
    end
  end

  // ===========================================================================
  // Bin sequence
  // ===========================================================================

  task automatic run_bin(bin_t bin);
    int  frames;
    bit  killed;
    int  ends_before;
    build_frames(bin);
    reference(bin);
    overflow     = $urandom_range(0, 3) == 0;
    hyp_expected = ((bin.k == 2) ? bin.blocks / 2 : bin.blocks) * NP;
    acc_expected = (bin.both ? 2 * bin.blocks : bin.blocks) * NP;
    current_tag  = bin.tag;
    phases_seen  = 0;
    ends_before  = ends_seen;
    current_live = 1;
    send_header(bin);
    frames = frame_exp.size();
    killed = bin.kill_frame == KILL_AT_HEADER;
    for (int f = 0; f < frames && !killed; f++) send_frame(bin, f, f == frames - 1, killed);
    if (killed) begin
      #(SETTLE);
      if (!planes.read_all) fail("read_all low after the bin was killed");
    end
    send_end(bin, killed);
    // Phase results that left before the kill may still arrive, and are
    // checked like any other, but the bin end must not.
    if (killed) begin
      repeat (50) next_cycle();
      if (ends_seen != ends_before) fail("bin end of a killed bin");
      $display("[%0t] bin k %0d blocks %0d both %0d killed after %0d phase results", $time,
               bin.k, bin.blocks, bin.both, phases_seen);
    end else begin
      while (ends_seen == ends_before) next_cycle();
      $display("[%0t] bin k %0d blocks %0d both %0d: %0d phases and the bin end match", $time,
               bin.k, bin.blocks, bin.both, phases_seen);
    end
    current_live = 0;
  endtask

  initial begin
    bin_t plan[$];
    int   job;
    planes.hdr_valid    = 1'b0;
    planes.hdr          = '0;
    planes.wr_valid     = '0;
    planes.wr_plane     = '0;
    planes.wr_index     = '0;
    planes.wr_data      = '0;
    planes.wr_final     = '0;
    planes.wr_exponent  = '0;
    planes.wr_block     = '0;
    planes.wr_first     = 1'b0;
    planes.end_valid    = 1'b0;
    planes.end_tag      = '0;
    planes.end_overflow = 1'b0;
    planes.end_killed   = 1'b0;
    kill.valid          = 1'b0;
    kill.tag            = '0;
    kill.whole_job      = 1'b0;
    kill.last_seq       = '0;
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));

    sbk_model_init(LOG2_N);
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);

    // K = 1 on one channel with a strong late block, both channels, K = 2,
    // the shortest bins, a bin killed in its third frame and one killed in
    // its last frame while its results leave, and one killed as its header
    // is taken
    job = 0;
    plan.push_back('{tag: '{ctx: 0, job: 1, bin: 0, noise: 0, seq: 0}, k: 1, blocks: 20, both: 0, kill_frame: -1, strong_frame: 19});
    plan.push_back('{tag: '{ctx: 0, job: 1, bin: 1, noise: 0, seq: 1}, k: 1, blocks: 20, both: 1, kill_frame: -1, strong_frame: 30});
    plan.push_back('{tag: '{ctx: 1, job: 2, bin: 0, noise: 0, seq: 0}, k: 2, blocks: 20, both: 0, kill_frame: -1, strong_frame: 17});
    plan.push_back('{tag: '{ctx: 1, job: 2, bin: 1, noise: 0, seq: 1}, k: 2, blocks: 2, both: 0, kill_frame: -1, strong_frame: 0});
    plan.push_back('{tag: '{ctx: 2, job: 3, bin: 0, noise: 0, seq: 0}, k: 1, blocks: 1, both: 0, kill_frame: -1, strong_frame: -1});
    plan.push_back('{tag: '{ctx: 2, job: 3, bin: 1, noise: 0, seq: 1}, k: 1, blocks: 3, both: 1, kill_frame: 2, strong_frame: -1});
    plan.push_back('{tag: '{ctx: 3, job: 4, bin: 0, noise: 0, seq: 0}, k: 1, blocks: 3, both: 1, kill_frame: -1, strong_frame: 0});
    plan.push_back('{tag: '{ctx: 3, job: 4, bin: 1, noise: 0, seq: 1}, k: 2, blocks: 4, both: 0, kill_frame: -1, strong_frame: 2});
    plan.push_back('{tag: '{ctx: 3, job: 4, bin: 2, noise: 0, seq: 2}, k: 2, blocks: 4, both: 0, kill_frame: 3, strong_frame: -1});
    plan.push_back('{tag: '{ctx: 3, job: 4, bin: 2, noise: 0, seq: 3}, k: 1, blocks: 2, both: 0, kill_frame: -1, strong_frame: 1});
    plan.push_back('{tag: '{ctx: 0, job: 5, bin: 0, noise: 0, seq: 2}, k: 1, blocks: 2, both: 1, kill_frame: KILL_AT_HEADER, strong_frame: -1});
    plan.push_back('{tag: '{ctx: 0, job: 5, bin: 0, noise: 0, seq: 3}, k: 1, blocks: 2, both: 1, kill_frame: -1, strong_frame: -1});
    foreach (plan[b]) run_bin(plan[b]);

    repeat (20) @(posedge clk);
    if (model_checked != plan.size()) fail($sformatf("%0d of %0d bins compared with the model", model_checked, plan.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
