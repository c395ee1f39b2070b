// =============================================================================
// sbk_tb_tests_sched.svh : scheduling, isolation and abort tests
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
  // bin of a long job that continues the bin before it, so that it waits as
  // the speculative one. Its noise pass must start within one slot of the
  // submission, and the long job's record must not change. The slot is the
  // longest gap between background slots so far, which includes the first
  // bin and its replica transform, because that bin can still be running
  // when the priority job is submitted.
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
      // one slot time from the background job's slots, once a bin that
      // continues its job has been taken
      seen = sched_slots_of(0, 0);
      while (sched_slots_of(0, 0) < seen + 2 || sbk_hub::slots[$].tag.ctx != 2'd0 ||
             sbk_hub::slots[$].tag.noise || sbk_hub::slots[$].new_job)
        sched_cycles(16);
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
    env.axi.max_latency  = 600;
    env.axi.rearm_killed = 1'b1;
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

  // ===========================================================================
  // Context registers
  // ===========================================================================

  static function bit [15:0] ctx_reg(int ctx, bit [15:0] offset);
    return CTX_BASE + CTX_STRIDE * 16'(ctx) + offset;
  endfunction

  task automatic set_setup(int ctx, int weight, bit high_priority);
    bit [31:0] value;
    value       = '0;
    value[3:0]  = 4'(weight);
    value[8]    = high_priority;
    env.apb.write_ok(ctx_reg(ctx, CTX_SETUP), value);
  endtask

  task automatic set_timeout(int ctx, int units);
    env.apb.write_ok(ctx_reg(ctx, CTX_TIMEOUT), 32'(units));
  endtask

  task automatic abort_context(int ctx, output longint unsigned cycle);
    env.apb.write_ok(ctx_reg(ctx, CTX_ABORT), 32'($urandom));
    cycle = sbk_hub::core_cycle;
    $display("[%0t] %s: ctx %0d aborted", $time, name, ctx);
  endtask

  task automatic read_queue(int ctx, output int entries, output bit running, output bit held);
    bit [31:0] value;
    env.apb.read_ok(ctx_reg(ctx, CTX_QUEUE), value);
    entries = int'(value[2:0]);
    running = value[4];
    held    = value[5];
  endtask

  // ===========================================================================
  // Short jobs at the layout size
  // ===========================================================================

  // Slots owned in the receiver build, filled by capture_slots
  longint unsigned slot_first[2];
  int              slot_owner[2];
  sbk_signal       fe_signal;

  task automatic capture_slots(int owner0, int owner1);
    sbk_job_cfg cfg;
    cfg       = l5_dual_cfg(4, LOG2_W_MIN, 2, -500.0);
    fe_signal = l5_signal(cfg, 1, default_cn0());
    env.fe.source = fe_signal;
    env.wait_linked(100000);
    env.capture_slot(owner0, 0, 1'b0, slot_first[0]);
    env.capture_slot(owner1, 1, 1'b0, slot_first[1]);
    slot_owner[0] = owner0;
    slot_owner[1] = owner1;
  endtask

  // Dual job of K blocks, or a pilot job, with its own snapshot or on the
  // context's own slot. Records are compared with the model only.
  function sbk_job short_job(string tag, int ctx, int bin_total, int k, bit pilot = 1'b0);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         truth_bin;
    int         slot;

    truth_bin   = $urandom_range(bin_total - 1, 0);
    cfg         = l5_dual_cfg(k, LOG2_W_MIN, bin_total, -1000.0 + real'($urandom_range(2000, 0)));
    cfg.mode    = pilot ? MODE_PILOT : MODE_DUAL;
    cfg.channel = pilot;
    if (offload) begin
      signal = l5_signal(cfg, truth_bin, default_cn0());
      job    = offload_job(tag, ctx, cfg, signal, truth_bin, phase_in_window(cfg, 0), $urandom_range(199, 0));
    end else begin
      slot = (slot_owner[0] == ctx) ? 0 : 1;
      if (slot_owner[slot] != ctx) $fatal(1, "%s: ctx %0d owns no slot", tag, ctx);
      cfg.start = 20'($urandom_range(12, 1));
      job = receiver_job(tag, ctx, cfg, fe_signal, truth_bin, slot, slot_first[slot]);
    end
    job.truth.valid = 1'b0;
    return job;
  endfunction

  // ===========================================================================
  // Record reader running beside a test
  // ===========================================================================

  bit     reader_stop;
  bit     reader_done;
  bit     refill[CTX];
  int     refill_bins = 4;
  int     refill_k    = 1;
  bit     refill_pilot = 1'b1;
  sbk_job read_jobs[$];

  typedef struct {
    longint unsigned cycle;
    int              ctx;
    int              slots;
  } sbk_submission_t;

  sbk_submission_t submissions[$];

  task automatic submit_counted(sbk_job job);
    sbk_submission_t entry;
    env.submit_job(job);
    entry.cycle = sbk_hub::core_cycle;
    entry.ctx   = job.ctx;
    entry.slots = 1 + int'(job.cfg.bin_count);
    submissions.push_back(entry);
  endtask

  // Reads every record, and submits a new job for a context in refill for
  // each record of that context, so its queue stays as long as it was
  task automatic reader();
    sbk_job job;
    reader_done = 1'b0;
    forever begin
      if (env.sb.outstanding() == 0) begin
        if (reader_stop) break;
        @(posedge env.sys.core_clk);
        continue;
      end
      env.wait_record(job);
      if (job == null) continue;
      read_jobs.push_back(job);
      if (refill[job.ctx] && !reader_stop)
        submit_counted(short_job($sformatf("%s_c%0d_%0d", name, job.ctx, env.next_job[job.ctx]), job.ctx,
                                 refill_bins, refill_k, refill_pilot));
    end
    reader_done = 1'b1;
  endtask

  task automatic start_reader();
    reader_stop = 1'b0;
    fork
      reader();
    join_none
  endtask

  task automatic stop_reader();
    foreach (refill[c]) refill[c] = 1'b0;
    reader_stop = 1'b1;
    wait (reader_done);
  endtask

  // Records of a context that matched the model
  function int matched_records(int ctx);
    int count;
    count = 0;
    foreach (env.sb.finished[i]) count += (env.sb.finished[i].ctx == ctx && env.sb.finished[i].matched);
    return count;
  endfunction

  // ===========================================================================
  // Slot events
  // ===========================================================================

  // Job numbers wrap at 256, so a long test starts the search at the job's
  // submission
  function int first_slot_index(int ctx, int job, longint unsigned from_cycle = 0);
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].cycle >= from_cycle && sbk_hub::slots[i].tag.ctx == 2'(ctx)
          && sbk_hub::slots[i].tag.job == 8'(job)) return i;
    return -1;
  endfunction

  function int last_slot_index(int ctx, int job);
    int found;
    found = -1;
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].tag.ctx == 2'(ctx) && sbk_hub::slots[i].tag.job == 8'(job)) found = i;
    return found;
  endfunction

  function int slots_between(int ctx, longint unsigned from_cycle, longint unsigned to_cycle, bit others);
    int count;
    count = 0;
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].cycle > from_cycle && sbk_hub::slots[i].cycle < to_cycle
          && ((sbk_hub::slots[i].tag.ctx == 2'(ctx)) != others))
        count++;
    return count;
  endfunction

  // ===========================================================================
  // Deficit round robin reference
  // ===========================================================================

  // Slot owners when every context always has a job: a context receives its
  // weight in credits when its turn comes and keeps the turn while it has
  // credits.
  static function void drr_sequence(int weights[CTX], int count, ref int owners[$]);
    int credits[CTX];
    int turn;
    owners.delete();
    foreach (credits[c]) credits[c] = 0;
    turn = 0;
    while (owners.size() < count) begin
      if (credits[turn] == 0) credits[turn] = (weights[turn] == 0) ? 1 : weights[turn];
      owners.push_back(turn);
      credits[turn]--;
      if (credits[turn] == 0) turn = (turn + 1) % CTX;
    end
  endfunction

  static function void window_range(int owners[$], int width, output int low[CTX], output int high[CTX]);
    int count[CTX];
    foreach (low[c]) begin
      low[c]  = width;
      high[c] = 0;
    end
    for (int first = 0; first + width <= owners.size(); first++) begin
      foreach (count[c]) count[c] = 0;
      for (int i = first; i < first + width; i++) count[owners[i]]++;
      foreach (count[c]) begin
        if (count[c] < low[c])  low[c]  = count[c];
        if (count[c] > high[c]) high[c] = count[c];
      end
    end
  endfunction

  // ===========================================================================
  // Four backlogged contexts weighted 4:2:1:1
  // ===========================================================================

  task automatic test_share();
    int              weights[CTX];
    int              order;
    int              programmed[CTX];
    int              shares[CTX];
    int              expected_owners[$];
    int              observed[$];
    int              low[CTX];
    int              high[CTX];
    int              seen_low[CTX];
    int              seen_high[CTX];
    int              remaining[CTX];
    int              run_ctx;
    int              run_length;
    int              longest[CTX];
    string           owners;
    int              first;
    int              best_first;
    int              best_length;
    int              target;
    int              next_submission;
    longint unsigned began;

    if (!offload) $fatal(1, "share runs in the offload build, where every context has a snapshot");
    shares = '{4, 2, 1, 1};
    shares.shuffle();

    // a fixed order of weights, one digit a context, such as 1124 for
    // weight 1 at context 0
    if ($value$plusargs("SBK_SHARE_ORDER=%d", order))
      for (int c = 0; c < CTX; c++) shares[c] = (order / (10 ** (CTX - 1 - c))) % 10;
    weights = shares;
    load_l5();
    for (int c = 0; c < CTX; c++) begin
      // weight 0 serves as 1
      programmed[c] = (weights[c] == 1 && $urandom_range(1, 0)) ? 0 : weights[c];
      set_setup(c, programmed[c], 1'b0);
    end
    $display("[%0t] share: weights %0d:%0d:%0d:%0d, programmed %0d:%0d:%0d:%0d", $time,
             weights[0], weights[1], weights[2], weights[3],
             programmed[0], programmed[1], programmed[2], programmed[3]);

    // three jobs queued per context, one more for each record
    refill_bins  = 12;
    refill_k     = 1;
    refill_pilot = 1'b1;
    for (int n = 0; n < 3; n++)
      for (int c = 0; c < CTX; c++)
        submit_counted(short_job($sformatf("share_c%0d_%0d", c, n), c, refill_bins, refill_k, refill_pilot));
    foreach (refill[c]) refill[c] = 1'b1;
    start_reader();

    target = 64 * 3 + 32;
    began  = sbk_hub::core_cycle;
    while (sbk_hub::slots.size() < target) begin
      repeat (1000) @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > 64'd20_000_000) $fatal(1, "share: only %0d slots issued", sbk_hub::slots.size());
    end
    stop_reader();

    // slots issued while every context had an unissued slot submitted before it
    foreach (remaining[c]) remaining[c] = 0;
    next_submission = 0;
    best_first  = 0;
    best_length = 0;
    first       = -1;
    foreach (sbk_hub::slots[i]) begin
      bit backlogged;
      while (next_submission < submissions.size() && submissions[next_submission].cycle < sbk_hub::slots[i].cycle) begin
        remaining[submissions[next_submission].ctx] += submissions[next_submission].slots;
        next_submission++;
      end
      backlogged = 1'b1;
      foreach (remaining[c]) backlogged &= (remaining[c] >= ((c == sbk_hub::slots[i].tag.ctx) ? 2 : 1));
      remaining[sbk_hub::slots[i].tag.ctx]--;
      if (backlogged && first < 0) first = i;
      if (!backlogged) first = -1;
      if (first >= 0 && i - first + 1 > best_length) begin
        best_first  = first;
        best_length = i - first + 1;
      end
      if (sbk_hub::slots[i].safe) `SBK_ERROR(("share: slot %0d of ctx %0d ran with the safe schedule", i,
                                              sbk_hub::slots[i].tag.ctx));
    end
    $display("[%0t] share: %0d slots, %0d in the longest backlogged run from slot %0d", $time,
             sbk_hub::slots.size(), best_length, best_first);
    if (best_length < 128)
      `SBK_ERROR(("share: only %0d consecutive slots with every context backlogged, 128 needed", best_length));

    // windows of the reference and of the run
    drr_sequence(weights, 64 * 8, expected_owners);
    window_range(expected_owners, 64, low, high);
    for (int i = best_first; i < best_first + best_length; i++) observed.push_back(int'(sbk_hub::slots[i].tag.ctx));
    window_range(observed, 64, seen_low, seen_high);
    owners = "";
    foreach (observed[i]) owners = {owners, $sformatf("%0d", observed[i])};
    $display("[%0t] share: slot owners %s", $time, owners);
    for (int c = 0; c < CTX; c++) begin
      $display("[%0t] share: ctx %0d weight %0d, reference %0d to %0d slots per 64, observed %0d to %0d",
               $time, c, weights[c], low[c], high[c], seen_low[c], seen_high[c]);
      if (seen_low[c] < low[c] - 1 || seen_high[c] > high[c] + 1)
        `SBK_ERROR(("share: ctx %0d weight %0d had %0d to %0d slots in a 64-slot window, its share is %0d to %0d",
                    c, weights[c], seen_low[c], seen_high[c], low[c], high[c]));
    end

    // a turn lasts at most twice the weight, the credits kept over a skipped
    // turn included, while the others wait
    run_ctx    = -1;
    run_length = 0;
    foreach (longest[c]) longest[c] = 0;
    foreach (observed[i]) begin
      if (observed[i] == run_ctx) run_length++;
      else begin
        run_ctx    = observed[i];
        run_length = 1;
      end
      if (run_length > longest[run_ctx]) longest[run_ctx] = run_length;
    end
    foreach (longest[c])
      if (longest[c] > 2 * weights[c])
        `SBK_ERROR(("share: ctx %0d weight %0d held %0d consecutive slots with every context backlogged",
                    c, weights[c], longest[c]));
    checks++;
  endtask

  // ===========================================================================
  // Priority start within one slot, also during speculative frames
  // ===========================================================================

  // The last accepted slot continues the job of the slot before it, so its
  // first frames run speculatively inside the previous bin
  function bit speculative_now();
    int last;
    last = sbk_hub::slots.size() - 1;
    if (last < 1) return 1'b0;
    return !sbk_hub::slots[last].tag.noise && sbk_hub::slots[last].tag.bin != 0
        && sbk_hub::slots[last].tag.ctx == sbk_hub::slots[last - 1].tag.ctx
        && sbk_hub::slots[last].tag.job == sbk_hub::slots[last - 1].tag.job;
  endfunction

  task automatic test_priority();
    int              urgent;
    int              rounds;
    int              speculative;
    sbk_job          job;
    bit [31:0]       unused;
    bit [31:0]       status;
    bit              error;
    longint unsigned submitted;
    int              first;
    int              last;
    int              slot_count;
    int              kept;
    int              seen;

    if (!offload) $fatal(1, "priority runs in the offload build, where every context has a snapshot");
    load_l5();
    urgent = $urandom_range(CTX - 1, 0);
    // weights above 1 give consecutive slots of one job, whose first frames are speculative
    for (int c = 0; c < CTX; c++) set_setup(c, (c == urgent) ? 1 : $urandom_range(4, 2), c == urgent);

    // the other contexts stay backlogged with dual jobs of several bins
    refill_bins  = 4;
    refill_k     = 4;
    refill_pilot = 1'b0;
    for (int c = 0; c < CTX; c++) begin
      if (c == urgent) continue;
      for (int n = 0; n < 2; n++)
        submit_counted(short_job($sformatf("priority_c%0d_%0d", c, n), c, refill_bins, refill_k, refill_pilot));
      refill[c] = 1'b1;
    end
    start_reader();

    rounds      = 6;
    speculative = 0;
    for (int r = 0; r < rounds; r++) begin
      job = short_job($sformatf("priority_urgent_%0d", r), urgent, 2, 2, 1'b1);
      env.write_descriptor(urgent, job.cfg);

      // even rounds right after a speculative slot command, odd rounds at random
      if (r % 2 == 0) begin
        seen = sbk_hub::slots.size();
        while (!(sbk_hub::slots.size() > seen && speculative_now())) @(posedge env.sys.core_clk);
      end else begin
        repeat ($urandom_range(6000, 1)) @(posedge env.sys.core_clk);
      end
      speculative += speculative_now();

      job.number       = env.next_job[urgent];
      job.submit_cycle = sbk_hub::core_cycle;
      env.apb.transfer(1'b1, ctx_reg(urgent, CTX_SUBMIT), 32'($urandom), unused, error, 1'b1);
      submitted = sbk_hub::core_cycle;
      if (error) $fatal(1, "priority: urgent submission refused with PSLVERR");
      env.sb.expect_job(job);
      env.next_job[urgent]++;
      env.apb.read_ok(ctx_reg(urgent, CTX_SUBMIT_STAT), status);
      if (status[3:0] != SUBMIT_ACCEPTED || status[15:8] != 8'(job.number))
        `SBK_ERROR(("priority: SUBMIT_STATUS 0x%08h, expected job %0d accepted", status, job.number));

      // at most one other slot between the submission and the urgent noise pass
      while (last_slot_index(urgent, job.number) < 0
             || sbk_hub::slots[last_slot_index(urgent, job.number)].tag.bin != job.cfg.bin_count - 1
             || sbk_hub::slots[last_slot_index(urgent, job.number)].tag.noise)
        @(posedge env.sys.core_clk);
      first = first_slot_index(urgent, job.number);
      last  = last_slot_index(urgent, job.number);
      slot_count = slots_between(urgent, submitted, sbk_hub::slots[first].cycle, 1'b1);
      kept       = kept_slots_between(urgent, submitted, sbk_hub::slots[first].cycle);
      $display("[%0t] priority: round %0d%s, urgent job %0d started %0d core cycles after its submission, %0d other slots before it, %0d kept",
               $time, r, speculative_now() ? " (speculative)" : "", job.number,
               sbk_hub::slots[first].cycle - submitted, slot_count, kept);
      if (!sbk_hub::slots[first].tag.noise)
        `SBK_ERROR(("priority: urgent job %0d began with bin %0d, not its noise pass", job.number,
                    sbk_hub::slots[first].tag.bin));
      // A bin offered before the submission may still be taken, and is then
      // killed and run again later. No other slot may run before the urgent
      // job, also while the urgent context's last job still commits.
      if (slot_count > 1 || kept != 0) begin
        `SBK_ERROR(("priority: %0d slots of other contexts were issued between the urgent submission and its first slot, %0d of them not killed",
                    slot_count, kept));
        show_slots(submitted, sbk_hub::slots[first].cycle);
      end

      // the urgent job keeps every slot until its last bin
      slot_count = slots_between(urgent, sbk_hub::slots[first].cycle, sbk_hub::slots[last].cycle, 1'b1);
      if (slot_count != 0)
        `SBK_ERROR(("priority: %0d slots of other contexts came between the urgent job's slots", slot_count));
      checks++;
    end
    if (speculative < 2)
      `SBK_ERROR(("priority: only %0d urgent submissions arrived during speculative frames", speculative));
    stop_reader();
  endtask

  // ===========================================================================
  // Priority job queued behind its context's last job
  // ===========================================================================

  // The urgent context's next job is submitted as the sequencer takes the
  // last bin of its running job. When that bin leaves the sequencer the new
  // job still waits for the last bin to commit and for its own begin, and
  // no slot of the backlogged contexts may be taken meanwhile. The timed
  // run also holds the first slot of the new job to one slot after its
  // submission, one slot being the gap between the running job's two bins.
  task automatic test_priority_queued(bit timed = 1'b0);
    localparam int ROUNDS = 4;
    int              urgent;
    sbk_job          running;
    sbk_job          queued;
    longint unsigned setup;
    longint unsigned started;
    longint unsigned last_cycle;
    longint unsigned slot_time;
    int              last;
    int              slot_count;
    int              kept;

    if (!offload) $fatal(1, "priority_queued runs in the offload build");
    load_l5();
    urgent = $urandom_range(CTX - 1, 0);
    for (int c = 0; c < CTX; c++) set_setup(c, (c == urgent) ? 1 : $urandom_range(4, 1), c == urgent);

    refill_bins  = 4;
    refill_k     = 2;
    refill_pilot = 1'b1;
    for (int c = 0; c < CTX; c++) begin
      if (c == urgent) continue;
      for (int n = 0; n < 2; n++)
        submit_counted(short_job($sformatf("priority_queued_c%0d_%0d", c, n), c, refill_bins, refill_k,
                                 refill_pilot));
      refill[c] = 1'b1;
    end
    start_reader();

    for (int r = 0; r < ROUNDS; r++) begin
      running = short_job($sformatf("priority_queued_running_%0d", r), urgent, 2, 2, 1'b1);
      env.submit_job(running);
      queued = short_job($sformatf("priority_queued_next_%0d", r), urgent, 2, 2, 1'b1);
      env.write_descriptor(urgent, queued.cfg);

      // the sequencer takes the running job's last bin
      last = -1;
      while (last < 0 || sbk_hub::slots[last].tag.noise ||
             int'(sbk_hub::slots[last].tag.bin) != int'(running.cfg.bin_count) - 1) begin
        @(posedge env.sys.core_clk);
        last = last_slot_index(urgent, running.number);
      end
      last_cycle = sbk_hub::slots[last].cycle;
      submit_staged(queued, setup);
      wait_first_slot(urgent, queued.number, 2000000, started);

      slot_count = slots_between(urgent, last_cycle, started, 1'b1);
      kept       = kept_slots_between(urgent, last_cycle, started);
      $display("[%0t] priority_queued: round %0d, job %0d submitted %0d cycles after the last bin of job %0d was taken, first slot %0d cycles later, %0d other slots, %0d kept",
               $time, r, queued.number, setup - last_cycle, running.number, started - setup, slot_count, kept);
      if (!sbk_hub::slots[first_slot_index(urgent, queued.number)].tag.noise)
        `SBK_ERROR(("priority_queued: job %0d began with a bin, not its noise pass", queued.number));
      if (kept != 0 || slot_count > 1) begin
        `SBK_ERROR(("priority_queued: round %0d, %0d slots of other contexts between the last bin of job %0d and the first slot of job %0d, %0d of them not killed",
                    r, slot_count, running.number, queued.number, kept));
        show_slots(last_cycle, started);
      end

      // start within one slot
      if (timed) begin
        slot_time = last_cycle - first_slot_cycle_of_bin(urgent, running.number, 0);
        $display("[%0t] priority_queued_start: round %0d, job %0d started %0d cycles after submission, slot %0d cycles",
                 $time, r, queued.number, started - setup, slot_time);
        if (started - setup > slot_time)
          `SBK_ERROR(("priority_queued_start: round %0d, job %0d started %0d cycles after its submission, one slot is %0d",
                      r, queued.number, started - setup, slot_time));
      end
      checks++;
    end
    stop_reader();
  endtask

  // Cycle of the first slot of one bin of a job
  function longint unsigned first_slot_cycle_of_bin(int ctx, int job, int bin);
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].tag.ctx == 2'(ctx) && sbk_hub::slots[i].tag.job == 8'(job)
          && !sbk_hub::slots[i].tag.noise && sbk_hub::slots[i].tag.bin == 8'(bin))
        return sbk_hub::slots[i].cycle;
    $fatal(1, "%s: ctx %0d job %0d never took bin %0d", name, ctx, job, bin);
    return 0;
  endfunction

  // ===========================================================================
  // Second priority context during the first one's speculative bin
  // ===========================================================================

  // Two priority contexts beside two backlogged ones. The second priority
  // job is submitted right after the sequencer takes a speculative bin of
  // the first one's job, and must start within one slot, the gap between
  // the first job's last two slots.
  task automatic test_priority_two();
    localparam int ROUNDS = 4;
    int              first_ctx;
    int              second_ctx;
    sbk_job          running;
    sbk_job          second;
    longint unsigned setup;
    longint unsigned started;
    longint unsigned slot_time;
    longint unsigned began;
    int              seen;
    int              last;
    int              late;

    if (!offload) $fatal(1, "priority_two runs in the offload build");
    load_l5();
    first_ctx  = $urandom_range(CTX - 1, 0);
    second_ctx = (first_ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    for (int c = 0; c < CTX; c++) begin
      if (c == first_ctx || c == second_ctx) set_setup(c, 1, 1'b1);
      else set_setup(c, $urandom_range(4, 2), 1'b0);
    end

    refill_bins  = 4;
    refill_k     = 2;
    refill_pilot = 1'b1;
    for (int c = 0; c < CTX; c++) begin
      if (c == first_ctx || c == second_ctx) continue;
      for (int n = 0; n < 2; n++)
        submit_counted(short_job($sformatf("priority_two_c%0d_%0d", c, n), c, refill_bins, refill_k, refill_pilot));
      refill[c] = 1'b1;
    end
    start_reader();

    late = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      running = short_job($sformatf("priority_two_first_%0d", r), first_ctx, 4, 2, 1'b1);
      env.submit_job(running);
      second = short_job($sformatf("priority_two_second_%0d", r), second_ctx, 2, 2, 1'b1);
      env.write_descriptor(second_ctx, second.cfg);

      // a speculative bin of the first priority job
      seen = sbk_hub::slots.size();
      while (!(sbk_hub::slots.size() > seen && speculative_now() &&
               sbk_hub::slots[$].tag.ctx == 2'(first_ctx) && sbk_hub::slots[$].tag.job == 8'(running.number)))
        @(posedge env.sys.core_clk);
      last      = sbk_hub::slots.size() - 1;
      slot_time = sbk_hub::slots[last].cycle - sbk_hub::slots[last-1].cycle;
      submit_staged(second, setup);
      wait_first_slot(second_ctx, second.number, 2000000, started);

      $display("[%0t] priority_two: round %0d, ctx %0d job %0d started %0d cycles after submission during bin %0d of ctx %0d, slot %0d cycles",
               $time, r, second_ctx, second.number, started - setup, sbk_hub::slots[last].tag.bin, first_ctx,
               slot_time);
      if (started - setup > slot_time) begin
        `SBK_ERROR(("priority_two: round %0d, ctx %0d job %0d started %0d cycles after its submission, one slot is %0d",
                    r, second_ctx, second.number, started - setup, slot_time));
        show_slots(setup, started);
        late++;
      end

      // both records before the next round
      began = sbk_hub::core_cycle;
      while (!running.matched || !second.matched) begin
        @(posedge env.sys.core_clk);
        if (sbk_hub::core_cycle - began > 2000000)
          $fatal(1, "priority_two: round %0d, the priority records never matched", r);
      end
      checks++;
    end
    $display("[%0t] priority_two: %0d of %0d rounds over one slot", $time, late, ROUNDS);
    stop_reader();
  endtask

  // ===========================================================================
  // Priority context with a full ring
  // ===========================================================================

  // The priority context has a one-entry ring that is not read, and two jobs
  // queued behind the one whose record fills it. It must not hold the slot
  // boundary while its ring is full, so the backlogged context keeps taking
  // slots and writing records. Once its ring is read again the queued jobs
  // finish and every record is compared with the model.
  task automatic test_priority_ring_full();
    int              urgent;
    int              other;
    sbk_job          filler;
    sbk_job          waiting[2];
    bit [15:0]       head;
    bit [15:0]       empty_head;
    int              done;
    int              slot_count;
    longint unsigned began;
    longint unsigned full_cycle;

    if (!offload) $fatal(1, "priority_ring_full runs in the offload build");
    load_l5();
    urgent = $urandom_range(CTX - 1, 0);
    other  = (urgent + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    set_setup(urgent, 1, 1'b1);
    set_setup(other, 2, 1'b0);
    env.rings.setup(urgent, env.rings.base[urgent], 0);
    env.rings.reading[urgent] = 1'b0;
    empty_head = env.rings.head[urgent];

    refill_bins  = 2;
    refill_k     = 2;
    refill_pilot = 1'b1;
    for (int n = 0; n < 2; n++)
      submit_counted(short_job($sformatf("priority_ring_full_c%0d_%0d", other, n), other, refill_bins, refill_k,
                               refill_pilot));
    refill[other] = 1'b1;
    start_reader();

    filler = short_job("priority_ring_full_filler", urgent, 1, 2, 1'b1);
    env.submit_job(filler);
    foreach (waiting[n]) begin
      waiting[n] = short_job($sformatf("priority_ring_full_waiting_%0d", n), urgent, 2, 2, 1'b1);
      env.submit_job(waiting[n]);
    end

    // the filler's record takes the only entry
    began = sbk_hub::core_cycle;
    do begin
      repeat (200) @(posedge env.sys.core_clk);
      env.rings.read_head(urgent, head);
      if (sbk_hub::core_cycle - began > 2000000) $fatal(1, "priority_ring_full: the priority ring never filled");
    end while (head == empty_head);
    full_cycle = sbk_hub::core_cycle;

    // the backlogged context goes on
    done  = matched_records(other);
    began = sbk_hub::core_cycle;
    while (matched_records(other) < done + 3) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > 1000000)
        $fatal(1, "priority_ring_full: ctx %0d wrote %0d records in %0d cycles while the ring of priority ctx %0d was full",
               other, matched_records(other) - done, sbk_hub::core_cycle - began, urgent);
    end
    slot_count = slots_between(other, full_cycle, sbk_hub::core_cycle, 1'b0);
    $display("[%0t] priority_ring_full: ctx %0d took %0d slots and wrote 3 records while the ring of ctx %0d was full",
             $time, other, slot_count, urgent);
    if (slot_count < 3)
      `SBK_ERROR(("priority_ring_full: ctx %0d took only %0d slots while the priority ring was full", other, slot_count));
    foreach (waiting[n])
      if (waiting[n].matched) `SBK_ERROR(("priority_ring_full: job %0d finished with its ring full", waiting[n].number));

    // reading again lets the queued priority jobs finish
    env.rings.reading[urgent] = 1'b1;
    began = sbk_hub::core_cycle;
    while (!filler.matched || !waiting[0].matched || !waiting[1].matched) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > 2000000)
        $fatal(1, "priority_ring_full: the priority records never matched once the ring was read");
    end
    stop_reader();
    checks++;
  endtask

  // ===========================================================================
  // Isolation under abort, timeout and read error
  // ===========================================================================

  task automatic test_isolation(string kind);
    sbk_job          victim;
    sbk_job          queued[$];
    sbk_job          later;
    sbk_job          job;
    sbk_tag_t        tag;
    int              ctx;
    int              others[$];
    int              other_jobs[CTX];
    int              units;
    int              first;
    longint unsigned deadline;
    longint unsigned abort_cycle;

    if (kind == "axi_error" && !offload) $fatal(1, "isolation_axi_error runs in the offload build");
    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    if (offload) begin
      for (int c = 0; c < CTX; c++) if (c != ctx) others.push_back(c);
    end else begin
      others.push_back((ctx + 1) % CTX);
      if ($urandom_range(1, 0)) capture_slots(ctx, others[0]);
      else                      capture_slots(others[0], ctx);
    end

    // victim job of six dual bins, and two short jobs behind it
    victim = short_job($sformatf("isolation_%s_victim", kind), ctx, 6, 4);
    if (kind == "timeout") begin
      units = 64;
      set_timeout(ctx, units);
      victim.end_status = STATUS_TIMEOUT;
    end else if (kind == "abort") begin
      victim.end_status = STATUS_ABORTED;
    end else begin
      victim.expect_axi_error = 1'b1;
      victim.fail_bin         = $urandom_range(4, 1);
      tag       = '0;
      tag.ctx   = 2'(ctx);
      tag.job   = 8'(env.next_job[ctx]);
      tag.bin   = 8'(victim.fail_bin);
      env.axi.arm_error(tag);
    end
    env.submit_job(victim);
    if (kind != "timeout") begin
      for (int n = 0; n < 2; n++) begin
        job = short_job($sformatf("isolation_%s_queued_%0d", kind, n), ctx, 2, 2);
        if (kind == "abort") job.end_status = STATUS_FLUSHED;
        queued.push_back(job);
        env.submit_job(job);
      end
    end

    // the other contexts run two jobs each
    foreach (others[i]) begin
      for (int n = 0; n < 2; n++) begin
        env.submit_job(short_job($sformatf("isolation_%s_c%0d_%0d", kind, others[i], n), others[i], 4, 4));
        other_jobs[others[i]]++;
      end
    end
    start_reader();

    if (kind == "abort") begin
      while (sbk_scoreboard::committed_bins(victim) == 0) @(posedge env.sys.core_clk);
      repeat ($urandom_range(3000, 0)) @(posedge env.sys.core_clk);
      abort_context(ctx, abort_cycle);
    end
    stop_reader();

    // the victim's context goes on after the event
    if (kind == "timeout") set_timeout(ctx, 0);
    later = short_job($sformatf("isolation_%s_after", kind), ctx, 2, 2);
    env.submit_job(later);
    env.wait_records(1);

    foreach (others[i])
      if (matched_records(others[i]) != other_jobs[others[i]])
        `SBK_ERROR(("isolation_%s: ctx %0d has %0d records equal to its solo run, expected %0d", kind,
                    others[i], matched_records(others[i]), other_jobs[others[i]]));
    if (!victim.matched) `SBK_ERROR(("isolation_%s: the victim's record differs from the model", kind));
    foreach (queued[i])
      if (!queued[i].matched) `SBK_ERROR(("isolation_%s: queued job %0d record differs", kind, queued[i].number));
    if (!later.matched) `SBK_ERROR(("isolation_%s: the job after the event differs from the model", kind));

    // a timeout counts from the job's first slot
    if (kind == "timeout") begin
      first    = first_slot_index(ctx, victim.number);
      deadline = sbk_hub::slots[first].cycle + 64'(TIMEOUT_UNIT) * 64'(units);
      if (victim.record_cycle <= deadline)
        `SBK_ERROR(("isolation_timeout: record read at core cycle %0d, before the deadline %0d",
                    victim.record_cycle, deadline));
      foreach (sbk_hub::slots[i])
        if (sbk_hub::slots[i].tag.ctx == 2'(ctx) && sbk_hub::slots[i].tag.job == 8'(victim.number)
            && sbk_hub::slots[i].cycle > deadline + 16)
          `SBK_ERROR(("isolation_timeout: bin %0d issued %0d core cycles after the deadline",
                      sbk_hub::slots[i].tag.bin, sbk_hub::slots[i].cycle - deadline));
      foreach (sbk_hub::bin_events[i])
        if (sbk_hub::bin_events[i].tag.ctx == 2'(ctx) && sbk_hub::bin_events[i].tag.job == 8'(victim.number)
            && sbk_hub::bin_events[i].commit && sbk_hub::bin_events[i].cycle > deadline + 16)
          `SBK_ERROR(("isolation_timeout: bin %0d committed %0d core cycles after the deadline",
                      sbk_hub::bin_events[i].tag.bin, sbk_hub::bin_events[i].cycle - deadline));
      $display("[%0t] isolation_timeout: first slot at %0d, deadline %0d, %0d bins committed", $time,
               sbk_hub::slots[first].cycle, deadline, victim.fail_bin);
    end
    if (kind == "axi_error" && !env.axi.injected)
      `SBK_ERROR(("isolation_axi_error: no burst of bin %0d was read, so no error was injected", victim.fail_bin));
    checks++;
  endtask

  // ===========================================================================
  // Abort while the combiner buffer fills, then another context completes
  // ===========================================================================

  task automatic test_abort_combiner();
    sbk_job          victim;
    sbk_job          other;
    int              ctx;
    int              other_ctx;
    int              delay;
    int              headers;
    longint unsigned abort_cycle;

    if (!offload) $fatal(1, "abort_combiner runs in the offload build");
    load_l5();
    ctx       = $urandom_range(CTX - 1, 0);
    other_ctx = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    start_reader();
    for (int round = 0; round < 3; round++) begin
      victim = short_job($sformatf("abort_combiner_victim_%0d", round), ctx, 3, 10);
      victim.end_status = STATUS_ABORTED;
      other  = short_job($sformatf("abort_combiner_other_%0d", round), other_ctx, 2, 4);
      env.submit_job(victim);
      env.submit_job(other);

      // abort after the combiner took a bin header of the victim
      headers = 0;
      while (headers == 0) begin
        @(posedge env.sys.core_clk);
        foreach (sbk_hub::plane_headers[i])
          headers += (sbk_hub::plane_headers[i].tag.ctx == 2'(ctx) && sbk_hub::plane_headers[i].tag.job == 8'(victim.number)
                      && !sbk_hub::plane_headers[i].tag.noise);
      end
      delay = $urandom_range(2 * FRAME_CYCLES, 0);
      repeat (delay) @(posedge env.sys.core_clk);
      abort_context(ctx, abort_cycle);
      $display("[%0t] abort_combiner: round %0d aborted %0d core cycles after the bin header", $time, round, delay);
      while (env.sb.outstanding() != 0) @(posedge env.sys.core_clk);
      if (!other.matched) `SBK_ERROR(("abort_combiner: round %0d, the other context's record differs", round));
      checks++;
    end
    stop_reader();

    // both contexts run on
    victim = short_job("abort_combiner_victim_after", ctx, 2, 4);
    other  = short_job("abort_combiner_other_after", other_ctx, 2, 4);
    env.submit_job(victim);
    env.submit_job(other);
    env.wait_records(2);
  endtask

  // ===========================================================================
  // Overflow retry in one context, the others untouched
  // ===========================================================================

  task automatic test_overflow_isolation();
    sbk_job job;
    sbk_job others[$];
    int     retried_slots;

    if (!offload) $fatal(1, "overflow_isolation runs in the offload build");
    load_l5();
    job = interferer_job("overflow_isolation", 4, LOG2_W_MIN, 4, 2.5);
    env.submit_job(job);
    for (int c = 0; c < CTX; c++) begin
      if (c == job.ctx) continue;
      others.push_back(short_job($sformatf("overflow_isolation_c%0d", c), c, 3, 4));
      env.submit_job(others[$]);
    end
    env.wait_records(CTX);

    // the model's bins again for the retry order, after the other records
    env.sb.predict(job, job.got);
    check_retry_order(job);
    if (job.got[0][31:24] == 0) `SBK_ERROR(("overflow_isolation: the interfered record counts no retry"));

    // retried slots run with the safe schedule, and only in the interfered context
    retried_slots = 0;
    foreach (sbk_hub::slots[i]) begin
      if (!sbk_hub::slots[i].safe) continue;
      if (sbk_hub::slots[i].tag.ctx != 2'(job.ctx))
        `SBK_ERROR(("overflow_isolation: ctx %0d ran bin %0d with the safe schedule", sbk_hub::slots[i].tag.ctx,
                    sbk_hub::slots[i].tag.bin));
      else retried_slots++;
    end
    if (retried_slots != int'(job.got[0][31:24]))
      `SBK_ERROR(("overflow_isolation: %0d safe slots, the record counts %0d retries", retried_slots,
                  job.got[0][31:24]));
    foreach (others[i])
      if (!others[i].matched || others[i].got[0][31:24] != 0)
        `SBK_ERROR(("overflow_isolation: ctx %0d record differs or counts retries", others[i].ctx));
    checks++;
  endtask

  // ===========================================================================
  // Receiver slots raced by a joined capture and by jobs of other contexts
  // ===========================================================================

  task automatic test_slot_race();
    sbk_job_cfg      cfg;
    sbk_job          job;
    sbk_job          joined;
    longint unsigned count_at_write;
    longint unsigned first;
    longint          signal_base;
    bit [31:0]       value;
    int              owner;
    int              rival;
    int              state;
    int              width;

    if (offload) $fatal(1, "slot_race runs in the receiver build");
    load_l5();
    owner = $urandom_range(CTX - 1, 0);
    rival = (owner + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    cfg       = l5_dual_cfg(4, LOG2_W_MIN, 2, -500.0);
    fe_signal = l5_signal(cfg, 1, default_cn0());
    env.fe.source = fe_signal;
    env.wait_linked(100000);

    // owner captures slot 1 and queues a job on it
    env.capture_slot(owner, 1, 1'b0, slot_first[1]);
    slot_owner[1] = owner;
    slot_owner[0] = -1;
    job = short_job("slot_race_owner", owner, 3, 4);
    env.submit_job(job);

    // the rival's joined capture and jobs on slots it does not hold are refused
    env.capture_write(rival, 2'b11, 1'b1, 1'b1, count_at_write);
    slot_state_is(0, SLOT_FREE, "after a refused joined capture");
    slot_state_is(1, SLOT_VALID, "after a refused joined capture");
    cfg = job.cfg.copy(); cfg.source = SOURCE_SLOT1;  refuse(rival, cfg, SUBMIT_BAD_SOURCE);
    cfg = job.cfg.copy(); cfg.source = SOURCE_SLOT0;  refuse(rival, cfg, SUBMIT_BAD_SOURCE);
    cfg = job.cfg.copy(); cfg.source = SOURCE_JOINED; refuse(rival, cfg, SUBMIT_BAD_SOURCE);
    env.release_slots(rival, 2'b10, 1'b1);

    // a slot outside the owner's partition is refused too
    env.apb.write_ok(ctx_reg(owner, CTX_SLOT_PART), 32'h1);
    cfg = job.cfg.copy(); cfg.source = SOURCE_SLOT1;  refuse(owner, cfg, SUBMIT_BAD_PARTITION);
    env.apb.write_ok(ctx_reg(owner, CTX_SLOT_PART), 32'h3);
    env.wait_records(1);
    env.release_slots(owner, 2'b10, 1'b0);

    // the rival's joined capture, raced by the former owner's submissions
    env.capture_write(rival, 2'b11, 1'b0, 1'b1, count_at_write);
    cfg = job.cfg.copy(); cfg.source = SOURCE_SLOT1;  refuse(owner, cfg, SUBMIT_BAD_SOURCE);
    cfg = job.cfg.copy(); cfg.source = SOURCE_SLOT0;  refuse(owner, cfg, SUBMIT_BAD_SOURCE);
    cfg = job.cfg.copy(); cfg.source = SOURCE_JOINED; refuse(rival, cfg, SUBMIT_BAD_SOURCE);
    env.capture_write(owner, 2'b10, 1'b1, 1'b0, count_at_write);
    env.wait_slot_state(1, SLOT_VALID, 64'd8 * SLOT_SAMPLES * 32);
    env.apb.read_ok(REG_SLOT0_FIRST, value);
    first = value;

    // a pilot job of 20 blocks over both slots of the rival
    cfg = new();
    if (!cfg.randomize() with { bin_count == 2; log2_w == LOG2_W_MIN; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = MODE_PILOT;
    cfg.channel   = 1'b1;
    cfg.k         = 5'd20;
    cfg.data_set  = SET_L5_DATA;
    cfg.pilot_set = SET_L5_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.source    = SOURCE_JOINED;
    cfg.length    = 20'(2 * SLOT_SAMPLES);
    cfg.plan_bins(-600.0, 25.0);
    joined = env.new_job("slot_race_joined", rival, cfg);
    env.slot_snapshot(joined, first, 2 * SLOT_SAMPLES, signal_base);
    env.set_truth(joined, fe_signal, signal_base, 0);
    joined.truth.valid = 1'b0;
    width  = 1 << cfg.log2_w;
    cfg.w0 = 14'((joined.truth.phase - $urandom_range(width - 3, 2) + NP) % NP);
    env.submit_job(joined);
    env.release_slots(rival, 2'b01, 1'b1);
    env.wait_records(1);
    env.release_slots(rival, 2'b11, 1'b0);
    slot_state_is(0, SLOT_FREE, "after the joined release");
    slot_state_is(1, SLOT_FREE, "after the joined release");
  endtask

  // ===========================================================================
  // Read error on the first burst of a bin while every context is busy
  // ===========================================================================

  task automatic test_axi_error_busy();
    sbk_job   victim;
    sbk_tag_t tag;
    int       ctx;

    if (!offload) $fatal(1, "axi_error_busy runs in the offload build");
    load_l5();
    env.axi.min_latency = $urandom_range(300, 1);
    env.axi.max_latency = 600;
    ctx    = $urandom_range(CTX - 1, 0);
    victim = short_job("axi_error_busy_victim", ctx, 4, 4);
    victim.expect_axi_error = 1'b1;
    victim.fail_bin         = $urandom_range(3, 0);
    tag     = '0;
    tag.ctx = 2'(ctx);
    tag.job = 8'(env.next_job[ctx]);
    tag.bin = 8'(victim.fail_bin);
    env.axi.arm_error(tag);
    env.submit_job(victim);
    for (int c = 0; c < CTX; c++)
      if (c != ctx) env.submit_job(short_job($sformatf("axi_error_busy_c%0d", c), c, 3, 4));
    env.wait_records(CTX);
    if (!env.axi.injected)
      `SBK_ERROR(("axi_error_busy: no burst of bin %0d was read, so no error was injected", victim.fail_bin));
    for (int c = 0; c < CTX; c++)
      if (matched_records(c) != 1) `SBK_ERROR(("axi_error_busy: ctx %0d record differs from the model", c));
    checks++;
  endtask

  // ===========================================================================
  // Job end behind another context's ring write
  // ===========================================================================

  // Every write response comes 30,000 cycles after its data, so context 0's
  // record holds the peak unit's record port and no other end is taken
  // meanwhile. Context 1's first job ends in that time with its second job
  // queued. All three records must match the model.
  bit              end_watching;
  longint unsigned end_offered_cycle;
  longint unsigned end_taken_cycle;

  task automatic watch_record_port(int ctx);
    realtime offered;
    realtime taken;
    offered           = sbk_hub::record_offered[ctx];
    taken             = sbk_hub::record_taken[ctx];
    end_offered_cycle = 0;
    end_taken_cycle   = 0;
    while (end_watching) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::record_offered[ctx] != offered && end_offered_cycle == 0)
        end_offered_cycle = sbk_hub::core_cycle;
      if (sbk_hub::record_taken[ctx] != taken && end_taken_cycle == 0)
        end_taken_cycle = sbk_hub::core_cycle;
    end
  endtask

  task automatic test_end_behind_record();
    localparam int LATENCY = 30000;
    sbk_job          first;
    sbk_job          ended;
    sbk_job          queued;
    longint unsigned end_cycle;

    if (!offload) $fatal(1, "end_behind_record runs in the offload build");
    load_l5();
    env.record_limit          = 64'd1_000_000;
    env.axi.min_write_latency = LATENCY;
    env.axi.max_write_latency = LATENCY;
    end_watching = 1'b1;
    fork
      watch_record_port(0);
    join_none

    first  = short_job("behind_first", 0, 1, 1, 1'b1);
    ended  = short_job("behind_ended", 1, 3, 1, 1'b1);
    queued = short_job("behind_queued", 1, 2, 1, 1'b1);
    env.submit_job(first);
    env.submit_job(ended);
    env.submit_job(queued);
    env.wait_records(3);
    end_watching = 1'b0;

    // the last commit of context 1's first job falls inside context 0's
    // record offer
    end_cycle = 0;
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'd1 && sbk_hub::bin_events[i].tag.job == 8'(ended.number)
          && sbk_hub::bin_events[i].commit && sbk_hub::bin_events[i].cycle > end_cycle)
        end_cycle = sbk_hub::bin_events[i].cycle;
    $display("[%0t] %s: ctx 0 record offered at %0d, taken at %0d, ctx 1 job %0d last commit at %0d",
             $time, name, end_offered_cycle, end_taken_cycle, ended.number, end_cycle);
    if (end_offered_cycle == 0 || end_cycle <= end_offered_cycle || end_cycle >= end_taken_cycle)
      `SBK_ERROR(("end_behind_record: ctx 1 job %0d did not end while ctx 0's record was offered",
                  ended.number));
    for (int c = 0; c < 2; c++)
      if (matched_records(c) != c + 1) `SBK_ERROR(("end_behind_record: ctx %0d records differ from the model", c));
    checks++;
  endtask

  // ===========================================================================
  // Reserved snapshot source
  // ===========================================================================

  // Source 3 names no receiver slot, so it is refused with BAD_SOURCE even
  // when the context owns both slots. The same job from slot 0 then runs,
  // and its record matches the model.
  task automatic test_source_reserved();
    sbk_job_cfg      good;
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned first[2];
    int              ctx;

    if (offload) $fatal(1, "source_reserved runs in the receiver build");
    ctx    = $urandom_range(CTX - 1, 0);
    good   = l5_dual_cfg(4, LOG2_W_MIN, 2, 0.0);
    signal = l5_signal(good, 0, default_cn0());
    load_l5();
    env.fe.source = signal;
    env.wait_linked(100000);
    env.capture_slot(ctx, 0, 1'b0, first[0]);
    env.capture_slot(ctx, 1, 1'b0, first[1]);

    // refused with both slots owned
    good.start = 20'($urandom_range(16, 1));
    job = receiver_job("source_reserved", ctx, good, signal, 0, 0, first[0]);
    job.truth.valid = 1'b0;
    cfg = good.copy();
    cfg.source = 2'd3;
    refuse(ctx, cfg, SUBMIT_BAD_SOURCE);

    // the context is not held up by the refusal
    env.submit_job(job);
    env.wait_records(1);
    if (matched_records(ctx) != 1) `SBK_ERROR(("source_reserved: ctx %0d record differs from the model", ctx));
    checks++;
  endtask

  // ===========================================================================
  // Snapshot length after an unlike descriptor
  // ===========================================================================

  // Long and short jobs are submitted in turn to one context, each with a
  // snapshot of exactly the length it needs, which is accepted, and each
  // again with one sample less, which is refused with BAD_SOURCE. A check
  // that used the length needed by the previous descriptor fails both ways.
  task automatic test_snapshot_length();
    sbk_job_cfg cfg;
    sbk_job     jobs[2];
    sbk_signal  signal;
    int         ks[2];
    int         ctx;

    if (!offload) $fatal(1, "snapshot_length runs in the offload build");
    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    ks  = '{$urandom_range(10, 8), $urandom_range(2, 1)};

    // exact lengths accepted
    foreach (ks[i]) begin
      cfg = l5_dual_cfg(ks[i], LOG2_W_MIN, 2, 0.0);
      cfg.start = 20'($urandom_range(16, 1));
      signal = l5_signal(cfg, 0, default_cn0());
      signal.place_boundary(real'(cfg.start), $urandom_range(99, 0));
      jobs[i] = env.new_job($sformatf("snapshot_length_k%0d", ks[i]), ctx, cfg);
      env.offload_snapshot(jobs[i], signal, 0);
      jobs[i].truth.valid = 1'b0;
      if (jobs[i].cfg.length != 20'(jobs[i].cfg.snapshot_needed()))
        `SBK_ERROR(("snapshot_length: K %0d snapshot of %0d samples, %0d needed", ks[i],
                    jobs[i].cfg.length, jobs[i].cfg.snapshot_needed()));
      env.submit_job(jobs[i]);
    end

    // one sample short refused, long after short and short after long
    for (int n = 0; n < 2; n++) begin
      cfg = jobs[n].cfg.copy();
      cfg.length = cfg.length - 20'd1;
      refuse(ctx, cfg, SUBMIT_BAD_SOURCE);
    end

    env.wait_records(2);
    if (matched_records(ctx) != 2)
      `SBK_ERROR(("snapshot_length: %0d of 2 records of ctx %0d match the model", matched_records(ctx), ctx));
    checks++;
  endtask
