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
    bit     committed;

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

    committed = 1'b0;
    while (!committed) begin
      foreach (sbk_hub::bin_events[i])
        if (sbk_hub::bin_events[i].tag.ctx == 2'd0 && sbk_hub::bin_events[i].tag.job == 8'(aborted.number)
            && !sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].commit)
          committed = 1'b1;
      if (!committed) sched_cycles(16);
    end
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

  // Code sets and the AXI window outside the partition are refused with
  // BAD_PARTITION, which is checked after every other field. A job inside a
  // narrowed partition runs.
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
