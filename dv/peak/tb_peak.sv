// =============================================================================
// tb_peak.sv : peak unit testbench against a reference list
// =============================================================================

`timescale 1ns/1ps

module tb_peak;
  import sbk_pkg::*;

  localparam int WATCHDOG = 20000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  sbk_result_if results ();
  sbk_job_if    jobs ();
  sbk_record_if records ();
  sbk_kill_if   kill ();

  sbk_peak dut (
    .clk    (clk),
    .rst_n  (rst_n),
    .results(results),
    .jobs   (jobs),
    .records(records),
    .kill   (kill)
  );

  // ===========================================================================
  // Run settings
  // ===========================================================================

  int     job_total     = 40;
  int     stall_percent = 30;   // record ready low
  int     gap_percent   = 20;   // gaps outside bursts
  int     pair_percent  = 35;   // interleaved context pairs
  int     error_percent = 10;   // jobs ended by a read failure
  int     kill_percent  = 50;   // discards followed by a kill
  int     kills_sent    = 0;
  bit     trace         = 0;
  int     end_wait      = 0;    // least cycles from outcome to end
  int     noise_retry_percent = 0;
  int     hold_left     = 0;    // long record stall
  int     result_stalls = 0;
  int     stalls_by_kind[4] = '{default: 0};
  int     stalls_after_noise = 0;
  int     stalls_killed = 0;
  int     stalls_after_end = 0;
  int     stalls_after_insert = 0;
  bit     accepted_inserted = 0;
  bit     sending_killed = 0;
  sbk_result_kind_e last_kind = RESULT_PHASE;
  int     stale_segments = 0;
  int     errors        = 0;
  longint cycle         = 0;
  longint progress      = 0;
  int     records_seen  = 0;
  int     outcomes_seen = 0;
  int     longest_burst = 0;
  int     burst_run     = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $error("%s", message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (results.valid && results.ready || records.valid && records.ready ||
        jobs.start_valid && jobs.start_ready || jobs.end_valid && jobs.end_ready)
      progress = cycle;
    if (rst_n && cycle - progress > WATCHDOG) $fatal(1, "no transfer for %0d cycles", WATCHDOG);
  end

  // Result runs and stalls
  always @(posedge clk) begin
    if (rst_n && results.valid && results.ready) begin
      burst_run++;
      if (burst_run > longest_burst) longest_burst = burst_run;
    end else begin
      burst_run = 0;
    end
    if (rst_n && results.valid && !results.ready) begin
      result_stalls++;
      stalls_by_kind[results.result.kind]++;
      if (last_kind == RESULT_NOISE) stalls_after_noise++;
      if (last_kind == RESULT_BIN_END) stalls_after_end++;
      if (accepted_inserted) stalls_after_insert++;
      if (sending_killed) stalls_killed++;
    end
    if (rst_n && results.valid && results.ready) last_kind = results.result.kind;
  end

  // ===========================================================================
  // Float conversion, datapath section 9
  // ===========================================================================

  function automatic logic [31:0] to_float(longint unsigned value, int exponent);
    int length = 0;
    longint unsigned mantissa;
    int biased;
    if (value == 0) return 32'd0;
    for (int b = 0; b < 64; b++) if (value[b]) length = b + 1;
    mantissa = (length >= 24) ? (value >> (length - 24)) : (value << (24 - length));
    biased = exponent + length - 24 + 64;
    if (biased > 255) return 32'hFFFF_FFFF;
    if (biased < 1) return 32'd0;
    return {biased[7:0], mantissa[23:0]};
  endfunction

  // Threshold, datapath section 10
  function automatic logic [31:0] threshold_word(logic [31:0] mean, logic [THRESH_W-1:0] factor);
    longint unsigned product;
    if (mean == 0 || factor == 0) return 32'd0;
    product = longint'(mean[23:0]) * longint'(factor);
    return to_float(product, int'(mean[31:24]) - 64 - 4);
  endfunction

  // ===========================================================================
  // Reference peak list, datapath section 11
  // ===========================================================================

  function automatic bit near(sbk_peak_t a, sbk_peak_t b);
    int bin_distance;
    int phase_distance;
    bin_distance   = int'(a.bin) - int'(b.bin);
    phase_distance = int'(a.phase) - int'(b.phase);
    if (bin_distance < 0) bin_distance = -bin_distance;
    if (phase_distance < 0) phase_distance = -phase_distance;
    if (NP - phase_distance < phase_distance) phase_distance = NP - phase_distance;
    return bin_distance <= 1 && phase_distance <= 2;
  endfunction

  class peak_reference;
    sbk_peak_t   list[$];
    logic [31:0] above;
    logic [31:0] threshold;
    logic [31:0] noise_mean;
    logic [31:0] hypotheses;
    logic [31:0] accesses;
    int          retries;
    int          bins_done;
    // working copy
    sbk_peak_t   work_list[$];
    logic [31:0] work_above;

    function new();
      list = {};
      work_list = {};
      above = 0;
      work_above = 0;
      hypotheses = 0;
      accesses = 0;
      retries = 0;
      bins_done = 0;
      threshold = 0;
      noise_mean = 0;
    endfunction

    function void noise(logic [31:0] mean, logic [THRESH_W-1:0] factor);
      noise_mean = mean;
      threshold  = threshold_word(mean, factor);
    endfunction

    function bit candidate(sbk_peak_t c);
      sbk_peak_t kept[$];
      int position;
      if (c.stat > threshold) work_above++;
      foreach (work_list[i])
        if (near(work_list[i], c) && work_list[i].stat >= c.stat) return 1'b0;
      foreach (work_list[i]) if (!near(work_list[i], c)) kept.push_back(work_list[i]);
      position = 0;
      foreach (kept[i]) if (kept[i].stat >= c.stat) position = i + 1;
      kept.insert(position, c);
      if (kept.size() > PEAKS) void'(kept.pop_back());
      work_list = kept;
      return position < PEAKS;
    endfunction

    function void bin_end(bit overflow, logic [31:0] bin_hypotheses, logic [31:0] bin_accesses);
      if (overflow) begin
        retries++;
        work_list  = list;
        work_above = above;
      end else begin
        list       = work_list;
        above      = work_above;
        hypotheses += bin_hypotheses;
        accesses   += bin_accesses;
        bins_done++;
      end
    endfunction

    function sbk_record_t record(sbk_tag_t tag, sbk_status_e status, logic [BIN_W-1:0] fail_bin);
      sbk_record_t r;
      r            = '0;
      r.ctx        = tag.ctx;
      r.job        = tag.job;
      r.status     = status;
      r.bins_done  = BIN_W'(bins_done);
      r.fail_bin   = fail_bin;
      r.peak_count = 4'(list.size());
      r.retries    = 8'(retries);
      r.noise_mean = noise_mean;
      r.threshold  = threshold;
      r.above      = above;
      r.hypotheses = hypotheses;
      r.accesses   = accesses;
      foreach (list[i]) r.peaks[i] = list[i];
      return r;
    endfunction
  endclass

  // Peak p as the record's strongest-first entry p
  function automatic sbk_peak_t peak_of(sbk_record_t r, int p);
    return r.peaks[p];
  endfunction

  // Record words, interface section 4
  function automatic logic [31:0] record_word(sbk_record_t r, int w);
    sbk_peak_t p;
    case (w)
      0: return {r.retries, r.peak_count, r.status, r.job, 6'd0, r.ctx};
      1: return {16'd0, r.fail_bin, r.bins_done};
      2: return r.noise_mean;
      3: return r.threshold;
      4: return r.above;
      5: return r.hypotheses;
      6: return r.accesses;
      7: return 32'd0;
      default: begin
        p = peak_of(r, (w - 8) / 3);
        case ((w - 8) % 3)
          0: return p.stat;
          1: return {8'd0, p.bin, 16'(p.phase)};
          default: return p.combination;
        endcase
      end
    endcase
  endfunction

  // ===========================================================================
  // Job generation
  // ===========================================================================

  typedef struct {
    sbk_result_t items[$];
    bit          outcome;       // last item reports an outcome
    bit          commit;
    bit          kill_after;    // kill the discarded slot and every later one
    logic [SLOT_SEQ_W-1:0] kill_first;
    logic [SLOT_SEQ_W-1:0] kill_last;
    bit          inserted[$];   // phase entered the list
  } segment_t;

  typedef struct {
    sbk_tag_t          tag;
    logic [THRESH_W-1:0] factor;
    segment_t          segments[$];
    sbk_record_t       record;
    sbk_status_e       status;
    logic [BIN_W-1:0]  fail_bin;
  } job_t;

  logic [JOB_W-1:0] job_number[CTX];
  logic [SLOT_SEQ_W-1:0] next_seq[CTX];

  // Every slot of a context takes the next number, as the scheduler stamps it
  function automatic logic [SLOT_SEQ_W-1:0] stamp(int ctx);
    stamp = next_seq[ctx];
    next_seq[ctx]++;
  endfunction

  function automatic void number_items(ref segment_t segment, input logic [SLOT_SEQ_W-1:0] seq);
    foreach (segment.items[i]) segment.items[i].tag.seq = seq;
  endfunction

  function automatic logic [31:0] random_float(logic [31:0] centre, logic [31:0] previous);
    int choice;
    int exponent;
    choice = $urandom_range(99);
    if (choice < 8) return 32'd0;
    if (choice < 25) return previous;
    if (choice < 30) return centre;
    if (choice < 38) return centre + 1;
    if (choice < 46) return centre - 1;
    if (choice < 80) exponent = int'(centre[31:24]) + $urandom_range(2) - 1;
    else exponent = $urandom_range(200, 41);
    if (exponent < 41) exponent = 41;
    if (exponent > 200) exponent = 200;
    return {exponent[7:0], 1'b1, 23'($urandom)};
  endfunction

  function automatic job_t make_job(int ctx);
    job_t job;
    peak_reference reference;
    logic [31:0] mean;
    logic [31:0] previous;
    int bin_total;
    int window;
    int w0;
    int committed_bins;
    bit error_end;
    int tail_discard;
    int order[$];
    sbk_result_t r;
    segment_t segment;

    reference = new();
    job.tag = '0;
    job.tag.ctx = CTX_W'(ctx);
    job.tag.job = job_number[ctx];
    job.tag.seq = next_seq[ctx];
    job_number[ctx]++;

    // threshold factor and noise mean
    case ($urandom_range(9))
      0: job.factor = '0;
      1: job.factor = THRESH_W'($urandom);
      default: job.factor = THRESH_W'($urandom_range(400, 1));
    endcase
    if ($urandom_range(9) == 0) mean = '0;
    else mean = {8'($urandom_range(200, 41)), 1'b1, 23'($urandom)};
    reference.noise(mean, job.factor);

    // saturated noise pass, run again
    if ($urandom_range(99) < noise_retry_percent) begin
      r = '0;
      r.tag = job.tag;
      r.tag.noise = 1'b1;
      r.kind = RESULT_NOISE;
      r.phase = PHASE_W'($urandom);
      r.stat = {8'($urandom_range(200, 41)), 1'b1, 23'($urandom)};
      r.combination = $urandom;
      r.overflow = 1'b1;
      segment.items = {r};
      segment.outcome = 1'b1;
      segment.commit = 1'b0;
      segment.kill_after = 1'b1;
      segment.kill_first = stamp(ctx);
      segment.kill_last = segment.kill_first;
      number_items(segment, segment.kill_first);
      job.segments.push_back(segment);
      reference.retries++;
    end

    r = '0;
    r.tag = job.tag;
    r.tag.noise = 1'b1;
    r.kind = RESULT_NOISE;
    r.phase = PHASE_W'($urandom);
    r.stat = mean;
    r.combination = $urandom;
    r.overflow = 1'b0;
    segment.items = {r};
    segment.outcome = 1'b1;
    segment.commit = 1'b1;
    segment.kill_after = 1'b0;
    number_items(segment, stamp(ctx));
    job.segments.push_back(segment);

    // window of code phases, often across the wrap
    bin_total = ($urandom_range(3) == 0) ? $urandom_range(40, 11) : $urandom_range(10, 1);
    window = $urandom_range(40, 3);
    case ($urandom_range(3))
      0: w0 = $urandom_range(3);
      1: w0 = NP - window + $urandom_range(4) - 2;
      default: w0 = $urandom_range(NP - 1);
    endcase
    w0 = (w0 + NP) % NP;

    // an occasional snapshot read failure
    error_end = ($urandom_range(99) < error_percent);
    committed_bins = error_end ? $urandom_range(bin_total - 1) : bin_total;

    // failing bin discarded before its read failed
    tail_discard = error_end && $urandom_range(1);

    previous = reference.threshold;
    for (int b = 0; b < committed_bins + tail_discard; b++) begin
      bit overflow;
      bit failing;
      failing = (b == committed_bins);
      overflow = failing || ($urandom_range(4) == 0);
      for (int attempt = 0; attempt < (overflow && !failing ? 2 : 1); attempt++) begin
        bit saturated;
        logic [31:0] bin_hypotheses;
        logic [31:0] bin_accesses;
        saturated = overflow && attempt == 0;
        segment.items = {};
        segment.inserted = {};
        order = {};
        for (int j = 0; j < window; j++) order.push_back(j);
        order.shuffle();
        // dropped lags, short bins
        if ($urandom_range(3) == 0) repeat ($urandom_range(window / 2)) void'(order.pop_back());
        foreach (order[j]) begin
          sbk_peak_t c;
          r = '0;
          r.tag = job.tag;
          r.tag.bin = BIN_W'(b);
          r.kind = RESULT_PHASE;
          r.phase = PHASE_W'((w0 + order[j]) % NP);
          r.stat = random_float(reference.threshold, previous);
          r.combination = $urandom;
          r.overflow = 1'b0;
          r.hypotheses = $urandom;
          r.accesses = $urandom;
          previous = r.stat;
          c.stat = r.stat;
          c.bin = r.tag.bin;
          c.phase = r.phase;
          c.combination = r.combination;
          segment.inserted.push_back(reference.candidate(c));
          segment.items.push_back(r);
        end
        bin_hypotheses = $urandom_range(1 << 22);
        bin_accesses = $urandom_range(1 << 20);
        r = '0;
        r.tag = job.tag;
        r.tag.bin = BIN_W'(b);
        r.kind = RESULT_BIN_END;
        r.phase = PHASE_W'($urandom);
        r.stat = $urandom;
        r.combination = $urandom;
        r.overflow = saturated;
        r.hypotheses = bin_hypotheses;
        r.accesses = bin_accesses;
        reference.bin_end(saturated, bin_hypotheses, bin_accesses);
        segment.items.push_back(r);
        segment.outcome = 1'b1;
        segment.commit = !saturated;
        segment.kill_after = saturated;
        segment.kill_first = stamp(ctx);
        segment.kill_last = segment.kill_first;
        number_items(segment, segment.kill_first);
        job.segments.push_back(segment);
        // Killed later bins still in flight, before or after the kill. The
        // kill goes out after the last segment that carries it.
        if (saturated && $urandom_range(99) < kill_percent) begin
          int discard;
          bit kill_late;
          discard = job.segments.size() - 1;
          kill_late = $urandom_range(1);
          if (kill_late) job.segments[discard].kill_after = 1'b0;
          for (int late = b + 1; late < bin_total && late <= b + 2; late++) begin
            if (late == b + 2 && $urandom_range(2) != 0) break;
            segment.items = {};
            segment.inserted = {};
            repeat ($urandom_range(window, 1)) begin
              r = '0;
              r.tag = job.tag;
              r.tag.bin = BIN_W'(late);
              r.kind = RESULT_PHASE;
              r.phase = PHASE_W'((w0 + $urandom_range(window - 1)) % NP);
              r.stat = random_float(reference.threshold, previous);
              r.combination = $urandom;
              segment.items.push_back(r);
            end
            if ($urandom_range(1)) begin
              r = '0;
              r.tag = job.tag;
              r.tag.bin = BIN_W'(late);
              r.kind = RESULT_BIN_END;
              r.overflow = 1'($urandom);
              r.hypotheses = $urandom;
              r.accesses = $urandom;
              segment.items.push_back(r);
            end
            segment.outcome = 1'b0;
            segment.commit = 1'b0;
            segment.kill_after = 1'b0;
            number_items(segment, stamp(ctx));
            job.segments[discard].kill_last = segment.items[0].tag.seq;
            job.segments.push_back(segment);
            stale_segments++;
          end
          if (kill_late) begin
            segment = job.segments[job.segments.size() - 1];
            segment.kill_after = 1'b1;
            segment.kill_first = job.segments[discard].kill_first;
            segment.kill_last = job.segments[discard].kill_last;
            job.segments[job.segments.size() - 1] = segment;
          end
        end
      end
    end

    job.status = error_end ? STATUS_AXI_ERROR : STATUS_OK;
    job.fail_bin = error_end ? BIN_W'(committed_bins) : '0;
    job.record = reference.record(job.tag, job.status, job.fail_bin);
    return job;
  endfunction

  // ===========================================================================
  // Expected outcomes and records
  // ===========================================================================

  sbk_tag_t    outcome_tag[$];
  bit          outcome_commit[$];
  int          outcomes_pending[CTX];
  longint      outcome_cycle[CTX];
  sbk_record_t record_queue[$];
  logic [THRESH_W-1:0] factor_of[logic [CTX_W+JOB_W-1:0]];

  always @(posedge clk) begin
    if (rst_n && jobs.bin_valid) begin
      outcomes_seen++;
      if (outcome_tag.size() == 0) begin
        fail($sformatf("unexpected outcome ctx %0d job %0d bin %0d noise %0d",
                       jobs.bin_tag.ctx, jobs.bin_tag.job, jobs.bin_tag.bin, jobs.bin_tag.noise));
      end else begin
        sbk_tag_t tag;
        bit commit;
        tag = outcome_tag.pop_front();
        commit = outcome_commit.pop_front();
        if (jobs.bin_tag.ctx != tag.ctx || jobs.bin_tag.job != tag.job ||
            jobs.bin_tag.noise != tag.noise || (!tag.noise && jobs.bin_tag.bin != tag.bin) ||
            jobs.bin_commit != commit)
          fail($sformatf("outcome ctx %0d job %0d bin %0d noise %0d commit %0d, expected ctx %0d job %0d bin %0d noise %0d commit %0d",
                         jobs.bin_tag.ctx, jobs.bin_tag.job, jobs.bin_tag.bin, jobs.bin_tag.noise,
                         jobs.bin_commit, tag.ctx, tag.job, tag.bin, tag.noise, commit));
        outcomes_pending[tag.ctx]--;
        outcome_cycle[tag.ctx] = cycle;
      end
    end
  end

  // Record ready with stalls, checked word by word
  logic             done_expected;
  logic [CTX_W-1:0] done_ctx_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      records.ready <= 1'b0;
      done_expected <= 1'b0;
    end else begin
      if (done_expected != jobs.done_valid || (done_expected && jobs.done_ctx != done_ctx_expected))
        fail($sformatf("done pulse %0d ctx %0d, expected %0d ctx %0d",
                       jobs.done_valid, jobs.done_ctx, done_expected, done_ctx_expected));
      done_expected <= 1'b0;
      if (records.valid && records.ready) begin
        records_seen++;
        if (record_queue.size() == 0) begin
          fail("unexpected record");
        end else begin
          sbk_record_t expected;
          expected = record_queue.pop_front();
          if (trace)
            $display("record ctx %0d job %0d status %0d bins %0d retries %0d peaks %0d threshold %08h",
                     expected.ctx, expected.job, expected.status, expected.bins_done,
                     expected.retries, expected.peak_count, expected.threshold);
          check_record(records.record, expected);
          done_expected <= 1'b1;
          done_ctx_expected <= expected.ctx;
        end
      end
      if (hold_left > 0) hold_left--;
      else if ($urandom_range(999) < 5) hold_left = $urandom_range(400, 50);
      records.ready <= hold_left == 0 && ($urandom_range(99) >= stall_percent);
    end
  end

  task automatic check_record(sbk_record_t got, sbk_record_t expected);
    for (int w = 0; w < RECORD_WORDS; w++) begin
      if (record_word(got, w) !== record_word(expected, w)) begin
        fail($sformatf("record ctx %0d job %0d: first wrong word %0d, expected %08h got %08h",
                       expected.ctx, expected.job, w, record_word(expected, w), record_word(got, w)));
        if (errors <= 30) $display("  threshold factor %04h", factor_of[{expected.ctx, expected.job}]);
        for (int v = 0; v < RECORD_WORDS; v++)
          if (errors <= 30)
            $display("  word %2d expected %08h got %08h%s", v, record_word(expected, v),
                     record_word(got, v), record_word(got, v) !== record_word(expected, v) ? "  <" : "");
        return;
      end
    end
    if (got !== expected) fail($sformatf("record ctx %0d job %0d differs outside the words", expected.ctx, expected.job));
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int burst_left = 0;

  task automatic put_result(sbk_result_t r);
    results.valid  <= 1'b1;
    results.result <= r;
    @(posedge clk);
    while (!results.ready) @(posedge clk);
  endtask

  // Gap after a result, none inside a burst
  task automatic result_gap();
    if (burst_left > 0) begin
      burst_left--;
      return;
    end
    if ($urandom_range(99) < 4) begin
      burst_left = $urandom_range(300, 30);
      return;
    end
    if ($urandom_range(99) < gap_percent) begin
      results.valid <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
    end
  endtask

  task automatic send_segment(segment_t segment);
    sending_killed = !segment.outcome;
    foreach (segment.items[i]) begin
      if (segment.outcome && i == segment.items.size() - 1) begin
        outcome_tag.push_back(segment.items[i].tag);
        outcome_commit.push_back(segment.commit);
        outcomes_pending[segment.items[i].tag.ctx]++;
      end
      put_result(segment.items[i]);
      accepted_inserted = i < segment.inserted.size() && segment.inserted[i];
      result_gap();
    end
    if (segment.kill_after) begin
      sbk_tag_t tag;
      tag = segment.items[segment.items.size() - 1].tag;
      results.valid <= 1'b0;
      while (outcomes_pending[tag.ctx] != 0) @(posedge clk);
      tag.bin = tag.noise ? '0 : tag.bin + 1'b1;
      tag.noise = 1'b0;
      tag.seq = segment.kill_first;
      kill.valid     <= 1'b1;
      kill.tag       <= tag;
      kill.whole_job <= 1'b0;
      kill.last_seq  <= segment.kill_last;
      @(posedge clk);
      kill.valid     <= 1'b0;
      kills_sent++;
    end
  endtask

  task automatic start_job(job_t job);
    results.valid        <= 1'b0;
    jobs.start_valid     <= 1'b1;
    jobs.start_tag       <= job.tag;
    jobs.start_threshold <= job.factor;
    @(posedge clk);
    while (!jobs.start_ready) @(posedge clk);
    jobs.start_valid     <= 1'b0;
    jobs.start_tag       <= '0;
  endtask

  task automatic end_job(job_t job);
    results.valid <= 1'b0;
    while (outcomes_pending[job.tag.ctx] != 0) @(posedge clk);
    repeat ($urandom_range(end_wait + 3, end_wait)) @(posedge clk);
    record_queue.push_back(job.record);
    factor_of[{job.tag.ctx, job.tag.job}] = job.factor;
    jobs.end_valid    <= 1'b1;
    jobs.end_tag      <= job.tag;
    jobs.end_status   <= job.status;
    jobs.end_fail_bin <= job.fail_bin;
    @(posedge clk);
    while (!jobs.end_ready) @(posedge clk);
    if (trace)
      $display("end ctx %0d job %0d, %0d cycles after the last outcome", job.tag.ctx, job.tag.job,
               cycle - outcome_cycle[job.tag.ctx]);
    jobs.end_valid    <= 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    int jobs_run;
    void'($value$plusargs("jobs=%d", job_total));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("pair=%d", pair_percent));
    void'($value$plusargs("error=%d", error_percent));
    void'($value$plusargs("kill=%d", kill_percent));
    void'($value$plusargs("end_wait=%d", end_wait));
    void'($value$plusargs("noise_retry=%d", noise_retry_percent));
    trace = $test$plusargs("trace");

    rst_n = 1'b0;
    results.valid = 1'b0;
    results.result = '0;
    jobs.start_valid = 1'b0;
    jobs.start_tag = '0;
    jobs.start_threshold = '0;
    jobs.end_valid = 1'b0;
    jobs.end_tag = '0;
    jobs.end_status = STATUS_OK;
    jobs.end_fail_bin = '0;
    kill.valid = 1'b0;
    kill.tag = '0;
    kill.whole_job = 1'b0;
    kill.last_seq = '0;
    foreach (job_number[c]) job_number[c] = JOB_W'($urandom);
    foreach (next_seq[c]) next_seq[c] = SLOT_SEQ_W'($urandom);
    foreach (outcomes_pending[c]) outcomes_pending[c] = 0;

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    jobs_run = 0;
    while (jobs_run < job_total) begin
      if ($urandom_range(99) < pair_percent) begin
        // two contexts, bins interleaved
        job_t first;
        job_t second;
        int ctx_a;
        int ctx_b;
        segment_t merged[$];
        ctx_a = $urandom_range(CTX - 1);
        ctx_b = (ctx_a + $urandom_range(CTX - 1, 1)) % CTX;
        first = make_job(ctx_a);
        second = make_job(ctx_b);
        start_job(first);
        send_segment(first.segments.pop_front());
        start_job(second);
        while (first.segments.size() + second.segments.size() > 0) begin
          if (second.segments.size() == 0 ||
              first.segments.size() > 0 && $urandom_range(1)) send_segment(first.segments.pop_front());
          else send_segment(second.segments.pop_front());
        end
        end_job(first);
        end_job(second);
        jobs_run += 2;
      end else begin
        job_t job;
        job = make_job($urandom_range(CTX - 1));
        start_job(job);
        foreach (job.segments[s]) send_segment(job.segments[s]);
        end_job(job);
        jobs_run++;
      end
    end

    // drain
    results.valid <= 1'b0;
    fork
      wait (record_queue.size() == 0 && outcome_tag.size() == 0);
      begin
        repeat (WATCHDOG) @(posedge clk);
        fail($sformatf("%0d records and %0d outcomes never came", record_queue.size(), outcome_tag.size()));
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);

    $display("jobs %0d, records %0d, outcomes %0d, kills %0d, killed runs %0d, longest result burst %0d, result stalls %0d",
             jobs_run, records_seen, outcomes_seen, kills_sent, stale_segments, longest_burst, result_stalls);
    $display("result stalls on phase %0d, bin end %0d, noise %0d, after a noise result %0d",
             stalls_by_kind[RESULT_PHASE], stalls_by_kind[RESULT_BIN_END], stalls_by_kind[RESULT_NOISE],
             stalls_after_noise);
    $display("result stalls on killed bins %0d, after a bin end %0d, after an insertion %0d",
             stalls_killed, stalls_after_end, stalls_after_insert);
    if (records_seen != jobs_run) fail($sformatf("%0d records for %0d jobs", records_seen, jobs_run));
    if (longest_burst < 20) fail($sformatf("longest back-to-back run only %0d results", longest_burst));
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
