// =============================================================================
// sbk_tb_tests_sched.svh : directed scheduler tests of the offload build
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function bit [15:0] sched_block(int ctx);
    return CTX_BASE + CTX_STRIDE * 16'(ctx);
  endfunction

  task automatic sched_cycles(int count);
    repeat (count) @(posedge env.sys.core_clk);
  endtask

  // Single-channel L5 pilot job with a short window
  function sbk_job_cfg pilot_cfg(int k, int bin_count, real low_hz);
    sbk_job_cfg cfg;
    cfg = new();
    if (!cfg.randomize()) $fatal(1, "job configuration does not randomize");
    cfg.mode      = MODE_PILOT;
    cfg.channel   = 1'b1;
    cfg.k         = 5'(k);
    cfg.log2_w    = 4'(LOG2_W_MIN);
    cfg.bin_count = 8'(bin_count);
    cfg.data_set  = SET_L5_DATA;
    cfg.pilot_set = SET_L5_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(low_hz, 500.0 / real'(k));
    return cfg;
  endfunction

  function sbk_job sched_job(string tag, int ctx, sbk_job_cfg cfg);
    sbk_signal signal;
    sbk_job    job;
    signal = l5_signal(cfg, 0, default_cn0());
    job = offload_job(tag, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(99, 0));
    job.truth.valid = 1'b0;
    return job;
  endfunction

  // Slots taken by the sequencer since a given index of the slot log
  function int sched_slots_of(int ctx, int first);
    int count;
    count = 0;
    for (int i = first; i < sbk_hub::slots.size(); i++)
      if (sbk_hub::slots[i].tag.ctx == 2'(ctx)) count++;
    return count;
  endfunction

  // Waits until a bin of the job has committed on job_bus
  task automatic sched_wait_commit(int ctx, int number);
    bit committed;
    committed = 1'b0;
    while (!committed) begin
      foreach (sbk_hub::bin_events[i])
        if (sbk_hub::bin_events[i].tag.ctx == 2'(ctx) && sbk_hub::bin_events[i].tag.job == 8'(number)
            && !sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].commit)
          committed = 1'b1;
      if (!committed) sched_cycles(16);
    end
  endtask

  // ===========================================================================
  // Shares of four backlogged contexts
  // ===========================================================================

  // Weights 4:2:1:1 over long pilot jobs. Every 64-slot window taken while
  // all four contexts still have bins to issue holds each context's share
  // to within one slot.
  task automatic test_sched_shares();
    int     weight[CTX];
    int     share[CTX];
    int     first;
    int     region_first;
    int     region_last;
    int     first_of[CTX];
    int     last_of[CTX];
    int     count[CTX];
    int     windows;
    int     bin_total;
    sbk_job job;

    if (!offload) $fatal(1, "sched_shares runs in the offload build");
    weight = '{4, 2, 1, 1};
    bin_total   = 40;
    load_l5();
    for (int c = 0; c < CTX; c++) env.apb.write_ok(sched_block(c) + CTX_SETUP, 32'(weight[c]));

    first = sbk_hub::slots.size();
    for (int c = 0; c < CTX; c++) begin
      job = sched_job($sformatf("share_%0d", c), c, pilot_cfg(1, bin_total, -2000.0 + 100.0 * c));
      env.submit_job(job);
    end
    env.wait_records(CTX);

    // slots while every context is backlogged
    for (int c = 0; c < CTX; c++) begin
      first_of[c] = -1;
      last_of[c]  = -1;
      share[c]    = 64 * weight[c] / 8;
    end
    for (int i = first; i < sbk_hub::slots.size(); i++) begin
      int c;
      c = int'(sbk_hub::slots[i].tag.ctx);
      if (first_of[c] < 0) first_of[c] = i;
      last_of[c] = i;
    end
    region_first = first;
    region_last  = sbk_hub::slots.size();
    for (int c = 0; c < CTX; c++) begin
      if (first_of[c] > region_first) region_first = first_of[c];
      if (last_of[c] < region_last) region_last = last_of[c];
    end

    windows = 0;
    for (int start = region_first; start + 63 < region_last; start++) begin
      for (int c = 0; c < CTX; c++) count[c] = 0;
      for (int i = start; i < start + 64; i++) count[int'(sbk_hub::slots[i].tag.ctx)]++;
      for (int c = 0; c < CTX; c++)
        if (count[c] > share[c] + 1 || count[c] < share[c] - 1)
          `SBK_ERROR(("sched_shares: ctx %0d took %0d of the 64 slots from slot %0d, share %0d",
                      c, count[c], start - first, share[c]));
      windows++;
    end
    if (windows == 0)
      `SBK_ERROR(("sched_shares: no 64-slot window with all four contexts backlogged (slots %0d to %0d)",
                  region_first - first, region_last - first));
    $display("[%0t] sched_shares: %0d windows of 64 slots checked", $time, windows);
    checks++;
  endtask

  // ===========================================================================
  // Priority re-acquisition
  // ===========================================================================

  // A one-bin priority job is submitted right after the sequencer takes a
  // bin of a long job, when that bin usually waits as the speculative one.
  // Its noise pass must start within one slot of the submission, and the
  // long job's record must not change.
  task automatic test_sched_priority();
    sbk_job          long_job;
    sbk_job          job;
    int              seen;
    int              preempts;
    int              kills_before;
    longint unsigned slot_time;
    longint unsigned previous;
    longint unsigned submitted;
    longint unsigned started;

    if (!offload) $fatal(1, "sched_priority runs in the offload build");
    load_l5();
    env.apb.write_ok(sched_block(1) + CTX_SETUP, 32'h0000_0101);

    long_job = sched_job("background", 0, pilot_cfg(4, 12, -1500.0));
    env.submit_job(long_job);

    preempts = 0;
    for (int round = 0; round < 3; round++) begin
      // one slot time from the background job's last two slots
      seen = sched_slots_of(0, 0);
      while (sched_slots_of(0, 0) < seen + 2) sched_cycles(16);
      previous  = 0;
      slot_time = 0;
      foreach (sbk_hub::slots[i]) begin
        if (sbk_hub::slots[i].tag.ctx != 2'd0) continue;
        if (previous != 0 && sbk_hub::slots[i].cycle - previous > slot_time)
          slot_time = sbk_hub::slots[i].cycle - previous;
        previous = sbk_hub::slots[i].cycle;
      end

      kills_before = sbk_hub::kills.size();
      job = sched_job($sformatf("priority_%0d", round), 1, pilot_cfg(1, 1, 700.0));
      env.submit_job(job);
      submitted = sbk_hub::core_cycle;

      started = 0;
      while (started == 0) begin
        foreach (sbk_hub::slots[i])
          if (sbk_hub::slots[i].tag.ctx == 2'd1 && sbk_hub::slots[i].tag.job == 8'(job.number))
            started = sbk_hub::slots[i].cycle;
        if (started == 0) sched_cycles(16);
        if (sbk_hub::core_cycle > submitted + 10 * slot_time + 100000)
          $fatal(1, "sched_priority: the priority job of round %0d never started", round);
      end
      if (started - submitted > slot_time)
        `SBK_ERROR(("sched_priority: round %0d started %0d cycles after its submission, one slot is %0d",
                    round, started - submitted, slot_time));
      for (int i = kills_before; i < sbk_hub::kills.size(); i++)
        if (sbk_hub::kills[i].tag.ctx == 2'd0 && !sbk_hub::kills[i].whole_job &&
            sbk_hub::kills[i].tag.bin != 8'hFF)
          preempts++;
      $display("[%0t] sched_priority: round %0d started %0d cycles after submission, slot %0d cycles",
               $time, round, started - submitted, slot_time);
      env.wait_records(1);
      checks++;
    end
    env.wait_records(1);
    if (preempts == 0)
      `SBK_ERROR(("sched_priority: no priority job arrived during a speculative bin"));
  endtask

  // ===========================================================================
  // Abort with a queue behind it
  // ===========================================================================

  // Context 0 runs one job with two queued behind it, context 2 runs its
  // own. The abort comes once bin 0 of context 0 has committed, while later
  // bins fill the combiner. The aborted job reports its committed bins, the
  // queued ones are flushed, and context 2's record does not change.
  task automatic test_sched_abort();
    sbk_job aborted;
    sbk_job flushed[2];
    sbk_job other;

    if (!offload) $fatal(1, "sched_abort runs in the offload build");
    load_l5();
    aborted = sched_job("aborted", 0, l5_dual_cfg(4, LOG2_W_MIN, 4, -1000.0));
    aborted.end_status = STATUS_ABORTED;
    env.submit_job(aborted);
    for (int n = 0; n < 2; n++) begin
      flushed[n] = sched_job($sformatf("flushed_%0d", n), 0, pilot_cfg(2, 2, 0.0));
      flushed[n].end_status = STATUS_FLUSHED;
      env.submit_job(flushed[n]);
    end
    other = sched_job("other", 2, l5_dual_cfg(4, LOG2_W_MIN, 3, 250.0));
    env.submit_job(other);

    sched_wait_commit(0, aborted.number);
    sched_cycles($urandom_range(400, 0));
    env.apb.write_ok(sched_block(0) + CTX_ABORT, 32'h1);
    env.wait_records(4);
    checks++;
  endtask

  // ===========================================================================
  // Timeout
  // ===========================================================================

  // Context 1 times out after a few slots, and context 3's job, submitted
  // between them, still matches the model.
  task automatic test_sched_timeout();
    sbk_job timed;
    sbk_job other;

    if (!offload) $fatal(1, "sched_timeout runs in the offload build");
    load_l5();
    env.apb.write_ok(sched_block(1) + CTX_TIMEOUT, 32'd24);
    timed = sched_job("timed", 1, l5_dual_cfg(4, LOG2_W_MIN, 6, -750.0));
    timed.end_status = STATUS_TIMEOUT;
    env.submit_job(timed);
    other = sched_job("untimed", 3, l5_dual_cfg(4, LOG2_W_MIN, 2, 500.0));
    env.submit_job(other);
    env.wait_records(2);
    checks++;
  endtask

  // ===========================================================================
  // Partitions
  // ===========================================================================

  // The limits of the data, exhaustive and full-code-space modes are
  // checked with the code sets each mode names. Code sets and the AXI window
  // outside the partition are refused with BAD_PARTITION, which is checked
  // after every other field. A job inside a narrowed partition runs.
  task automatic test_sched_partition();
    sbk_job     job;
    sbk_job_cfg cfg;
    bit [39:0]  last_byte;
    bit [27:0]  first_page;
    bit [27:0]  last_page;

    if (!offload) $fatal(1, "sched_partition runs in the offload build");
    load_l5();
    job = sched_job("inside", 1, l5_dual_cfg(2, LOG2_W_MIN, 2, 0.0));
    last_byte  = job.cfg.base + 40'(job.cfg.length) - 40'd1;
    first_page = job.cfg.base[39:12];
    last_page  = last_byte[39:12];

    // mode limits and the code sets each mode names
    cfg = job.cfg.copy(); cfg.mode = MODE_DATA; cfg.k = 5'd11;        refuse(1, cfg, SUBMIT_BAD_K);
    cfg = job.cfg.copy(); cfg.mode = MODE_EXHAUSTIVE; cfg.k = 5'd11;  refuse(1, cfg, SUBMIT_BAD_K);
    cfg = job.cfg.copy(); cfg.mode = MODE_FULL; cfg.k = 5'd1;         refuse(1, cfg, SUBMIT_BAD_K);
    cfg = job.cfg.copy(); cfg.mode = MODE_EXHAUSTIVE; cfg.channel = 1'b1;
    cfg.pilot_set = SET_SPARE;                                         refuse(1, cfg, SUBMIT_BAD_CODES);
    cfg = job.cfg.copy(); cfg.mode = MODE_EXHAUSTIVE; cfg.channel = 1'b0;
    cfg.pilot_set = SET_SPARE; cfg.bin_count = 8'd0;                   refuse(1, cfg, SUBMIT_BAD_BINS);
    cfg = job.cfg.copy(); cfg.mode = MODE_DATA; cfg.channel = 1'b1;
    cfg.pilot_set = SET_SPARE; cfg.bin_count = 8'd0;                   refuse(1, cfg, SUBMIT_BAD_BINS);

    // code sets
    env.apb.write_ok(sched_block(1) + CTX_CODE_PART, 32'(16'hFFFF & ~(16'h1 << SET_NOISE)));
    refuse(1, job.cfg.copy(), SUBMIT_BAD_PARTITION);
    cfg = job.cfg.copy(); cfg.r0 = RATE_ONE_WORD - 1; cfg.dr = 0;
    refuse(1, cfg, SUBMIT_BAD_RATE);
    env.apb.write_ok(sched_block(1) + CTX_CODE_PART, 32'(16'hFFFF & ~(16'h1 << SET_L5_PILOT)));
    refuse(1, job.cfg.copy(), SUBMIT_BAD_PARTITION);
    cfg = job.cfg.copy(); cfg.mode = MODE_DATA; cfg.channel = 1'b0;
    cfg.data_set = SET_L5_DATA;
    env.apb.write_ok(sched_block(1) + CTX_CODE_PART, 32'(16'hFFFF & ~(16'h1 << SET_L5_DATA)));
    refuse(1, cfg, SUBMIT_BAD_PARTITION);
    env.apb.write_ok(sched_block(1) + CTX_CODE_PART,
                     32'((16'h1 << SET_L5_DATA) | (16'h1 << SET_L5_PILOT) | (16'h1 << SET_NOISE)));

    // AXI window, one page short at either end
    env.apb.write_ok(sched_block(1) + CTX_WINDOW_FIRST, 32'(first_page + 28'd1));
    refuse(1, job.cfg.copy(), SUBMIT_BAD_PARTITION);
    env.apb.write_ok(sched_block(1) + CTX_WINDOW_FIRST, 32'(first_page));
    env.apb.write_ok(sched_block(1) + CTX_WINDOW_LAST, 32'(last_page - 28'd1));
    refuse(1, job.cfg.copy(), SUBMIT_BAD_PARTITION);
    env.apb.write_ok(sched_block(1) + CTX_WINDOW_LAST, 32'(last_page));
    env.submit_job(job);
    env.wait_records(1);
    checks++;
  endtask

  // ===========================================================================
  // Retry, read error and preemption in one run
  // ===========================================================================

  // Context 0 retries overflowing bins, context 1 meets a read error on the
  // first burst of a bin under random latency, context 2 runs a long pilot
  // job and priority context 3 arrives in the middle. Every record must
  // match its solo model run.
  task automatic test_sched_mix();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     retried;
    sbk_job     failed;
    sbk_job     job;
    sbk_tag_t   tag;
    int         seen;

    if (!offload) $fatal(1, "sched_mix runs in the offload build");
    env.axi.max_latency = 600;
    load_l5();
    env.apb.write_ok(sched_block(2) + CTX_SETUP, 32'h0000_0003);
    env.apb.write_ok(sched_block(3) + CTX_SETUP, 32'h0000_0101);

    cfg    = l5_dual_cfg(10, LOG2_W_MIN, 3, -750.0);
    signal = l5_signal(cfg, 1, default_cn0());
    signal.cw_amplitude = 10.0;
    signal.cw_hz        = 3100.0;
    retried = offload_job("mix_retry", 0, cfg, signal, 1, phase_in_window(cfg, 0),
                          $urandom_range(199, 0));
    retried.expect_retry = 1'b1;
    env.submit_job(retried);

    failed = sched_job("mix_error", 1, l5_dual_cfg(4, LOG2_W_MIN, 4, -250.0));
    failed.expect_axi_error = 1'b1;
    failed.fail_bin         = $urandom_range(3, 1);
    tag     = '0;
    tag.ctx = 2'd1;
    tag.job = 8'(env.next_job[1]);
    tag.bin = 8'(failed.fail_bin);
    env.axi.arm_error(tag);
    env.submit_job(failed);

    job = sched_job("mix_pilot", 2, pilot_cfg(2, 8, 0.0));
    env.submit_job(job);

    seen = sched_slots_of(0, 0);
    while (sched_slots_of(0, 0) < seen + 3) sched_cycles(16);
    job = sched_job("mix_priority", 3, pilot_cfg(1, 2, 1000.0));
    env.submit_job(job);

    env.wait_records(4);
    if (!env.axi.injected) `SBK_ERROR(("sched_mix: no burst of bin %0d was read", failed.fail_bin));
    checks++;
  endtask

  // ===========================================================================
  // Abort and timeout in the receiver build
  // ===========================================================================

  // Contexts 0 and 2 each capture a slot. Context 0's job is aborted after
  // its first commit with a second job queued, then a third one times out,
  // while context 2's two jobs run beside them and must match the model.
  task automatic test_sched_isolation();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    sbk_job          aborted;
    longint unsigned first[2];

    if (offload) $fatal(1, "sched_isolation runs in the receiver build");
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 4, -500.0);
    signal = l5_signal(cfg, 1, default_cn0());
    load_l5();
    env.fe.source = signal;
    env.wait_linked(100000);
    env.capture_slot(0, 0, 1'b0, first[0]);
    env.capture_slot(2, 1, 1'b0, first[1]);

    cfg.start = 20'($urandom_range(12, 1));
    aborted = receiver_job("rx_aborted", 0, cfg, signal, 1, 0, first[0]);
    aborted.truth.valid = 1'b0;
    aborted.end_status  = STATUS_ABORTED;
    env.submit_job(aborted);
    cfg = l5_dual_cfg(2, LOG2_W_MIN, 2, 0.0);
    cfg.start = 20'($urandom_range(12, 1));
    job = receiver_job("rx_flushed", 0, cfg, signal, 0, 0, first[0]);
    job.truth.valid = 1'b0;
    job.end_status  = STATUS_FLUSHED;
    env.submit_job(job);
    for (int n = 0; n < 2; n++) begin
      cfg = l5_dual_cfg(4, LOG2_W_MIN, 3, -250.0 + 500.0 * n);
      cfg.start = 20'($urandom_range(12, 1));
      job = receiver_job($sformatf("rx_other_%0d", n), 2, cfg, signal, 0, 1, first[1]);
      job.truth.valid = 1'b0;
      env.submit_job(job);
    end

    sched_wait_commit(0, aborted.number);
    env.apb.write_ok(sched_block(0) + CTX_ABORT, 32'h1);
    env.wait_records(2);

    env.apb.write_ok(sched_block(0) + CTX_TIMEOUT, 32'd20);
    cfg = l5_dual_cfg(4, LOG2_W_MIN, 6, -750.0);
    cfg.start = 20'($urandom_range(12, 1));
    job = receiver_job("rx_timed", 0, cfg, signal, 0, 0, first[0]);
    job.truth.valid = 1'b0;
    job.end_status  = STATUS_TIMEOUT;
    env.submit_job(job);
    env.wait_records(3);
    checks++;
  endtask

  // ===========================================================================
  // Abort with a full ring
  // ===========================================================================

  // Context 0 has a one-entry ring and three jobs queued behind its running
  // one. After the abort the ring holds the ABORTED record, the three queued
  // entries stay allocated until software reads the ring, and their FLUSHED
  // records then follow in queue order while context 1's job completes.
  task automatic test_sched_ring_full();
    sbk_job    aborted;
    sbk_job    job;
    bit [31:0] value;

    if (!offload) $fatal(1, "sched_ring_full runs in the offload build");
    load_l5();
    env.rings.setup(0, env.rings.base[0], 0);
    aborted = sched_job("full_aborted", 0, l5_dual_cfg(4, LOG2_W_MIN, 4, -1000.0));
    aborted.end_status = STATUS_ABORTED;
    env.submit_job(aborted);
    for (int n = 0; n < 3; n++) begin
      job = sched_job($sformatf("full_flushed_%0d", n), 0, pilot_cfg(1, 1, 0.0));
      job.end_status = STATUS_FLUSHED;
      env.submit_job(job);
    end
    job = sched_job("full_other", 1, l5_dual_cfg(4, LOG2_W_MIN, 2, 250.0));
    env.submit_job(job);

    sched_wait_commit(0, aborted.number);
    env.apb.write_ok(sched_block(0) + CTX_ABORT, 32'h1);
    sched_cycles(20000);
    env.apb.read_ok(sched_block(0) + CTX_QUEUE, value);
    if (value[2:0] != 3'd3)
      `SBK_ERROR(("sched_ring_full: QUEUE shows %0d entries with the ring full, expected 3", value[2:0]));
    env.wait_records(5);
    checks++;
  endtask

  // ===========================================================================
  // Constrained-random jobs under random weights and priorities
  // ===========================================================================

  // Eight to twelve dual and pilot jobs on L5 and E5a codes are submitted
  // over the four contexts at random times, with random weights, priority
  // bits and AXI latency, one read error and one overflowing job. Every
  // record must match its solo model run.
  task automatic test_sched_random();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    sbk_tag_t   tag;
    int         jobs;
    int         per_ctx[CTX];
    int         ctx;
    int         truth_bin;
    int         error_job;
    int         overflow_job;
    int         done;
    bit         pilot_mode;
    bit         e5;

    if (!offload) $fatal(1, "sched_random runs in the offload build");
    env.axi.max_latency = 600;
    load_l5();
    load_e5();
    for (int c = 0; c < CTX; c++) begin
      env.apb.write_ok(sched_block(c) + CTX_SETUP,
                       {23'h0, 1'($urandom_range(3, 0) == 0), 4'h0, 4'($urandom_range(15, 1))});
    end

    jobs         = $urandom_range(12, 8);
    error_job    = $urandom_range(jobs - 1, 0);
    overflow_job = (error_job + 1 + $urandom_range(jobs - 2, 0)) % jobs;
    done         = 0;
    for (int n = 0; n < jobs; n++) begin
      // keep room in the chosen queue by taking records first
      do ctx = $urandom_range(CTX - 1, 0); while (per_ctx[ctx] == 2 * QUEUE_DEPTH);
      while (env.sb.pending[ctx].size() == QUEUE_DEPTH) begin
        env.wait_records(1);
        done++;
      end
      per_ctx[ctx]++;
      pilot_mode = $urandom_range(1, 0) && n != overflow_job;
      e5         = $urandom_range(1, 0) && n != overflow_job;

      cfg = new();
      if (!cfg.randomize() with {
            bin_count inside {[1 : 5]};
            log2_w inside {[LOG2_W_MIN : LOG2_W_MIN + 1]};
          })
        $fatal(1, "job configuration does not randomize");
      cfg.mode    = pilot_mode ? MODE_PILOT : MODE_DUAL;
      cfg.channel = pilot_mode;
      if (pilot_mode) cfg.k = 5'($urandom_range(12, 1));
      if (n == overflow_job) cfg.k = 5'd10;
      if (n == error_job && cfg.bin_count < 2) cfg.bin_count = 8'd2;
      cfg.data_set  = e5 ? SET_E5A_DATA : SET_L5_DATA;
      cfg.pilot_set = e5 ? SET_E5A_PILOT : SET_L5_PILOT;
      cfg.noise_set = SET_NOISE;
      cfg.plan_bins(-3000.0 + real'($urandom_range(6000, 0)), 500.0 / real'(cfg.k));

      truth_bin = $urandom_range(cfg.bin_count - 1, 0);
      signal = new(e5 ? e5a_data : l5_data, e5 ? e5a_pilot : l5_pilot);
      signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
      signal.set_cn0(default_cn0() + 6.0 - real'($urandom_range(12, 0)));
      if (n == overflow_job) begin
        signal.cw_amplitude = 10.0;
        signal.cw_hz        = 3100.0;
      end
      job = offload_job($sformatf("random_%0d", n), ctx, cfg, signal, truth_bin,
                        phase_in_window(cfg, 0), $urandom_range(499, 0));
      job.truth.valid = 1'b0;
      if (n == error_job) begin
        job.expect_axi_error = 1'b1;
        job.fail_bin         = $urandom_range(cfg.bin_count - 1, 1);
        tag                  = '0;
        tag.ctx              = 2'(ctx);
        tag.job              = 8'(env.next_job[ctx]);
        tag.bin              = 8'(job.fail_bin);
        env.axi.arm_error(tag);
      end
      env.submit_job(job);
      sched_cycles($urandom_range(6000, 0));
    end
    env.wait_records(jobs - done);
    if (!env.axi.injected) `SBK_ERROR(("sched_random: the armed read error was never injected"));
    checks++;
  endtask
