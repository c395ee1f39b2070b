// =============================================================================
// sbk_tb_tests_review.svh : retry, priority, ring and timeout corner tests
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Runs the model on a job before submission and returns its retry count
  function int model_retries(sbk_job job, output int noise_retries, output bit bin_retried[$]);
    int sets[3];
    int retries;
    int bin_sum;

    sbk_model_init(LOG2_N);
    sets[0] = job.cfg.data_set;
    sets[1] = job.cfg.pilot_set;
    sets[2] = job.cfg.noise_set;
    foreach (sets[s])
      for (int w = 0; w < CODE_SET_WORDS; w++)
        sbk_model_code_word(sets[s], w, job.sets[sets[s]].word(w));
    sbk_model_snapshot_clear();
    foreach (job.snapshot[i]) sbk_model_snapshot_sample(i, int'(job.snapshot[i]));
    for (int w = 0; w < DESC_WORDS; w++) sbk_model_desc_word(w, job.cfg.word(w));
    void'(sbk_model_run_job(job.ctx, 0));

    retries = int'(sbk_model_record_word(0) >> 24);
    bin_sum = 0;
    bin_retried.delete();
    for (int b = 0; b < int'(job.cfg.bin_count); b++) begin
      bin_retried.push_back(sbk_model_bin_retried(b) != 0);
      bin_sum += (sbk_model_bin_retried(b) != 0);
    end
    noise_retries = retries - bin_sum;
    return retries;
  endfunction

  // Four-bin dual job with an interferer, drawn until the model retries
  // bin 1 alone, or the noise pass alone
  function sbk_job overflow_job(string tag, int ctx, bit noise_pass);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         noise_retries;
    bit         retried[$];
    bit         wanted;
    real        step_hz;
    int         line_bin;

    // the interferer sits on a 500 Hz line of bin 1 (or bin 0 for the
    // noise pass), and a step of a third of a line keeps the other bins off
    line_bin = noise_pass ? 0 : 1;
    for (int attempt = 0; attempt < 60; attempt++) begin
      step_hz = 500.0 / 3.0;
      cfg     = l5_dual_cfg(4, LOG2_W_MIN, 4, -500.0);
      cfg.plan_bins(-500.0, step_hz);
      signal = l5_signal(cfg, 0, default_cn0());
      signal.cw_amplitude = (noise_pass ? 3.0 : 1.2) + 0.05 * $urandom_range(60, 0);
      signal.cw_hz        = -500.0 + step_hz * line_bin + 500.0 * $urandom_range(7, 4);
      job = offload_job(tag, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(199, 0));
      job.truth.valid  = 1'b0;
      job.expect_retry = 1'b1;
      void'(model_retries(job, noise_retries, retried));
      if (noise_pass) wanted = (noise_retries == 1);
      else            wanted = (noise_retries == 0 && retried[0] == 0 && retried[1] == 1 && retried[2] == 0
                                && retried[3] == 0);
      $display("[%0t] %s: interferer %0.2f at %0.0f Hz, bins %0.1f Hz apart, model retries noise %0d, bins %0d%0d%0d%0d",
               $time, tag, signal.cw_amplitude, signal.cw_hz, step_hz, noise_retries,
               retried[0], retried[1], retried[2], retried[3]);
      if (wanted) return job;
    end
    $fatal(1, "%s: no interferer in 60 draws gave the wanted retry", tag);
    return null;
  endfunction

  // Same descriptor and snapshot again, so the run repeats cycle for cycle
  function sbk_job replay_job(string tag, sbk_job original);
    sbk_job job;
    job = env.new_job(tag, original.ctx, original.cfg.copy());
    job.snapshot     = original.snapshot;
    job.truth.valid  = 1'b0;
    job.expect_retry = original.expect_retry;
    return job;
  endfunction

  // SUBMIT of a staged descriptor with no idle cycle, returning the cycle
  // of its setup phase
  task automatic submit_staged(sbk_job job, output longint unsigned setup);
    send_submit(job, setup);
    check_accepted(job);
  endtask

  // SUBMIT alone, so that another transfer can follow it with no idle
  // cycle before its status is read
  task automatic send_submit(sbk_job job, output longint unsigned setup);
    bit [31:0] unused;
    bit        error;
    job.number       = env.next_job[job.ctx];
    job.submit_cycle = sbk_hub::core_cycle;
    env.apb.transfer(1'b1, ctx_reg(job.ctx, CTX_SUBMIT), 32'($urandom), unused, error, 1'b1);
    setup = env.apb.setup_cycle;
    if (error) `SBK_ERROR(("%s: ctx %0d submission refused with PSLVERR", name, job.ctx));
    env.sb.expect_job(job);
    env.next_job[job.ctx]++;
  endtask

  task automatic check_accepted(sbk_job job);
    bit [31:0] status;
    env.apb.read_ok(ctx_reg(job.ctx, CTX_SUBMIT_STAT), status);
    if (status[3:0] != SUBMIT_ACCEPTED || status[15:8] != 8'(job.number))
      `SBK_ERROR(("%s: SUBMIT_STATUS 0x%08h, expected job %0d accepted", name, status, job.number));
  endtask

  function void show_slots(longint unsigned from_cycle, longint unsigned to_cycle);
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].cycle >= from_cycle && sbk_hub::slots[i].cycle <= to_cycle)
        $display("  slot at cycle %0d: ctx %0d job %0d %s %0d%s", sbk_hub::slots[i].cycle,
                 sbk_hub::slots[i].tag.ctx, sbk_hub::slots[i].tag.job, sbk_hub::slots[i].tag.noise ? "noise" : "bin",
                 sbk_hub::slots[i].tag.bin, sbk_hub::slots[i].safe ? " safe" : "");
  endfunction

  // Slots of other contexts between two cycles that were not killed and
  // issued again later
  function int kept_slots_between(int ctx, longint unsigned from_cycle, longint unsigned to_cycle);
    int count;
    count = 0;
    foreach (sbk_hub::slots[i]) begin
      if (sbk_hub::slots[i].cycle <= from_cycle || sbk_hub::slots[i].cycle >= to_cycle
          || sbk_hub::slots[i].tag.ctx == 2'(ctx))
        continue;
      count += !slot_run_again(i);
    end
    return count;
  endfunction

  // A later slot of the log repeats this one. A rerun keeps the job, bin and
  // noise flag and may take a new number.
  function bit slot_run_again(int i);
    for (int j = i + 1; j < sbk_hub::slots.size(); j++)
      if (sbk_hub::slots[j].tag.ctx == sbk_hub::slots[i].tag.ctx &&
          sbk_hub::slots[j].tag.job == sbk_hub::slots[i].tag.job &&
          sbk_hub::slots[j].tag.bin == sbk_hub::slots[i].tag.bin &&
          sbk_hub::slots[j].tag.noise == sbk_hub::slots[i].tag.noise)
        return 1'b1;
    return 1'b0;
  endfunction

  function longint unsigned first_slot_cycle(int ctx, int job, longint unsigned from_cycle = 0);
    int index;
    index = first_slot_index(ctx, job, from_cycle);
    return (index < 0) ? 0 : sbk_hub::slots[index].cycle;
  endfunction

  task automatic wait_first_slot(int ctx, int job, longint unsigned limit, output longint unsigned cycle,
                                 input longint unsigned from_cycle = 0);
    longint unsigned began;
    began = sbk_hub::core_cycle;
    while (first_slot_index(ctx, job, from_cycle) < 0) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > limit) $fatal(1, "%s: ctx %0d job %0d got no slot", name, ctx, job);
    end
    cycle = first_slot_cycle(ctx, job, from_cycle);
  endtask

  function longint unsigned discard_cycle(int ctx, int job, int bin, bit noise);
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(ctx) && sbk_hub::bin_events[i].tag.job == 8'(job)
          && sbk_hub::bin_events[i].tag.noise == noise && (noise || sbk_hub::bin_events[i].tag.bin == 8'(bin))
          && !sbk_hub::bin_events[i].commit)
        return sbk_hub::bin_events[i].cycle;
    return 0;
  endfunction

  realtime core_period;

  task automatic measure_period();
    realtime earlier;
    @(posedge env.sys.core_clk);
    earlier = $realtime;
    @(posedge env.sys.core_clk);
    core_period = $realtime - earlier;
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (sbk_hub::core_cycle < cycle) @(posedge env.sys.core_clk);
  endtask

  // Marks the next record of a context as lost to a failed ring write
  task automatic lose_record(int ctx);
    void'(env.sb.pending[ctx].pop_front());
    if (!env.drop_bus_record(ctx)) `SBK_ERROR(("%s: the lost record never crossed record_bus", name));
    env.lost_records[ctx]++;
  endtask

  task automatic wait_ring_error(int ctx, longint unsigned limit, output bit [31:0] value);
    longint unsigned began;
    began = sbk_hub::core_cycle;
    do begin
      repeat (50) @(posedge env.sys.core_clk);
      env.apb.read_ok(ctx_reg(ctx, CTX_RING_ERROR), value);
      if (sbk_hub::core_cycle - began > limit) $fatal(1, "%s: RING_ERROR of ctx %0d never set", name, ctx);
    end while (!value[0]);
  endtask

  function int ring_writes(int ctx);
    int count;
    count = 0;
    foreach (env.axi.write_log[i])
      if (env.axi.write_log[i].address >= env.rings.base[ctx]
          && env.axi.write_log[i].address < env.rings.base[ctx] + 40'(RING_RECORD_BYTES * 16))
        count++;
    return count;
  endfunction

  // ===========================================================================
  // Discarded bin with later bins issued
  // ===========================================================================

  // Bin 1 overflows while bins 2 and 3 are already issued. They are killed
  // and run again under the same tag, and the job ends OK with one retry.
  // Then the noise pass overflows with bin 0 behind it.
  task automatic test_retry_reissue();
    sbk_job          job;
    longint unsigned discarded;
    int              issued;
    int              runs[4];

    if (!offload) $fatal(1, "retry_reissue runs in the offload build");
    load_l5();

    job = overflow_job("retry_bin1", $urandom_range(CTX - 1, 0), 1'b0);
    env.submit_job(job);
    env.wait_records(1);
    if (job.got[0][19:16] != STATUS_OK || job.got[0][31:24] != 8'd1)
      `SBK_ERROR(("retry_reissue: bin 1 job ended with status %0d and %0d retries, expected OK and 1",
                  job.got[0][19:16], job.got[0][31:24]));
    check_retry_order(job);

    discarded = discard_cycle(job.ctx, job.number, 1, 1'b0);
    issued = 0;
    foreach (runs[b]) runs[b] = 0;
    foreach (sbk_hub::slots[i]) begin
      if (sbk_hub::slots[i].tag.ctx != 2'(job.ctx) || sbk_hub::slots[i].tag.job != 8'(job.number)
          || sbk_hub::slots[i].tag.noise)
        continue;
      runs[int'(sbk_hub::slots[i].tag.bin)]++;
      if (sbk_hub::slots[i].tag.bin > 8'd1 && sbk_hub::slots[i].cycle < discarded) issued++;
    end
    $display("[%0t] retry_reissue: bin 1 discarded at cycle %0d with %0d later bins issued, slots per bin %0d %0d %0d %0d",
             $time, discarded, issued, runs[0], runs[1], runs[2], runs[3]);
    if (discarded == 0) `SBK_ERROR(("retry_reissue: no discard of bin 1 on job_bus"));
    if (issued == 0) `SBK_ERROR(("retry_reissue: no later bin was issued before bin 1 was discarded"));
    checks++;

    job = overflow_job("retry_noise", $urandom_range(CTX - 1, 0), 1'b1);
    env.submit_job(job);
    env.wait_records(1);
    if (job.got[0][19:16] != STATUS_OK || job.got[0][31:24] == 8'd0)
      `SBK_ERROR(("retry_reissue: noise job ended with status %0d and %0d retries, expected OK with a retry",
                  job.got[0][19:16], job.got[0][31:24]));
    if (discard_cycle(job.ctx, job.number, 0, 1'b1) == 0)
      `SBK_ERROR(("retry_reissue: no discard of the noise pass on job_bus"));
    check_retry_order(job);
    checks++;
  endtask

  // ===========================================================================
  // Job number wrapping past an aborted tag
  // ===========================================================================

  // The abort marks every slot of its job dead in the peak unit. The context
  // then runs 257 one-bin jobs, so its job number comes round to the aborted
  // one.
  task automatic test_retry_tag_reuse();
    sbk_job          victim;
    longint unsigned aborted;
    int              ctx;
    int              total;
    int              wrapped;

    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    if (!offload) capture_slots(ctx, (ctx + 1) % CTX);
    env.record_limit = 64'd2_000_000;

    victim = short_job("tag_victim", ctx, 4, 4);
    victim.end_status = STATUS_ABORTED;
    env.submit_job(victim);
    sched_wait_commit(ctx, victim.number);
    abort_context(ctx, aborted);
    env.wait_records(1);

    refill_bins  = 1;
    refill_k     = 1;
    refill_pilot = 1'b1;
    for (int n = 0; n < QUEUE_DEPTH; n++)
      submit_counted(short_job($sformatf("tag_reuse_%0d", n), ctx, refill_bins, refill_k, refill_pilot));
    refill[ctx] = 1'b1;
    start_reader();
    while (read_jobs.size() < 257 - QUEUE_DEPTH) @(posedge env.sys.core_clk);
    stop_reader();

    total   = 0;
    wrapped = 0;
    foreach (read_jobs[i]) begin
      total++;
      if (!read_jobs[i].matched || read_jobs[i].got[0][19:16] != STATUS_OK)
        `SBK_ERROR(("retry_tag_reuse: job %0d (tag %0d) ended with status %0d", read_jobs[i].number,
                    read_jobs[i].number % 256, read_jobs[i].got[0][19:16]));
      if (read_jobs[i].number != victim.number && read_jobs[i].number % 256 == victim.number % 256) wrapped++;
    end
    $display("[%0t] retry_tag_reuse: %0d one-bin jobs after the abort, %0d reused the aborted tag",
             $time, total, wrapped);
    if (total < 257) `SBK_ERROR(("retry_tag_reuse: only %0d jobs ran after the abort", total));
    if (wrapped == 0) `SBK_ERROR(("retry_tag_reuse: no job reused the aborted job's tag"));
    checks++;
  endtask

  // ===========================================================================
  // Discard and priority arrival in one cycle
  // ===========================================================================

  // A calibration run gives the cycle of bin 1's discard after the job's
  // first slot. The same job runs again with a priority submission placed
  // around that cycle, and the retry, both records and the priority start
  // must hold.
  task automatic test_retry_priority_race();
    localparam int DELTAS[5] = '{-3, -1, 0, 1, 3};
    sbk_job          base;
    sbk_job          job;
    sbk_job          urgent;
    longint unsigned first;
    longint unsigned offset;
    longint unsigned setup;
    longint unsigned discarded;
    longint unsigned started;
    int              closest;
    int              distance;

    if (!offload) $fatal(1, "retry_priority_race runs in the offload build");
    env.axi.min_latency     = 200;
    env.axi.max_latency     = 200;
    env.axi.arready_percent = 100;
    env.axi.rgap_percent    = 0;
    load_l5();
    set_setup(1, 1, 1'b1);

    base = overflow_job("race_calibration", 0, 1'b0);
    env.submit_job(base);
    env.wait_records(1);
    offset = discard_cycle(0, base.number, 1, 1'b0) - first_slot_cycle(0, base.number);
    $display("[%0t] retry_priority_race: bin 1 discarded %0d cycles after the first slot", $time, offset);

    closest = 1 << 30;
    foreach (DELTAS[d]) begin
      job = replay_job($sformatf("race_%0d", d), base);
      env.submit_job(job);
      urgent = short_job($sformatf("race_urgent_%0d", d), 1, 1, 1, 1'b1);
      env.write_descriptor(1, urgent.cfg);
      wait_first_slot(0, job.number, 200000, first);
      wait_until(first + offset + longint'(DELTAS[d]) - 1);
      submit_staged(urgent, setup);
      wait_first_slot(1, urgent.number, 400000, started);
      env.wait_records(2);

      discarded = discard_cycle(0, job.number, 1, 1'b0);
      distance  = int'(longint'(setup + 1) - longint'(discarded));
      if (distance < 0 ? -distance < closest : distance < closest) closest = distance < 0 ? -distance : distance;
      $display("[%0t] retry_priority_race: priority SUBMIT %0d cycles from the discard, first slot %0d cycles later, %0d other slots not killed before it",
               $time, distance, started - setup, kept_slots_between(1, setup, started));
      if (discarded == 0) `SBK_ERROR(("retry_priority_race: run %0d had no discard of bin 1", d));
      if (kept_slots_between(1, setup, started) > 1) begin
        `SBK_ERROR(("retry_priority_race: %0d other slots that were not killed before the priority job of run %0d",
                    kept_slots_between(1, setup, started), d));
        show_slots(setup - 20000, started);
      end
      if (job.got[0][19:16] != STATUS_OK || job.got[0][31:24] != 8'd1)
        `SBK_ERROR(("retry_priority_race: run %0d ended with status %0d and %0d retries", d,
                    job.got[0][19:16], job.got[0][31:24]));
      check_retry_order(job);
    end
    if (closest > 1) `SBK_ERROR(("retry_priority_race: no submission came within a cycle of the discard"));
    checks++;
  endtask

  // ===========================================================================
  // Priority arrivals across a running bin
  // ===========================================================================

  task automatic test_priority_offsets();
    localparam int ROUNDS = 10;
    sbk_job          background;
    sbk_job          job;
    int              urgent;
    int              seen;
    int              others;
    longint unsigned slot_time;
    longint unsigned previous;
    longint unsigned taken;
    longint unsigned offset;
    longint unsigned setup;
    longint unsigned started;

    if (!offload) $fatal(1, "priority_offsets runs in the offload build");
    load_l5();
    urgent = 1 + $urandom_range(CTX - 2, 0);
    set_setup(0, $urandom_range(4, 1), 1'b0);
    set_setup(urgent, 1, 1'b1);
    background = sched_job("offsets_background", 0, pilot_cfg(4, 40, -1500.0));
    env.submit_job(background);

    for (int r = 0; r < ROUNDS; r++) begin
      job = sched_job($sformatf("offsets_urgent_%0d", r), urgent, pilot_cfg(1, 1, 700.0));
      env.write_descriptor(urgent, job.cfg);

      // next background slot, and the longest background slot so far
      seen = sched_slots_of(0, 0);
      while (sched_slots_of(0, 0) < seen + ((r == 0) ? 4 : 1)) @(posedge env.sys.core_clk);
      taken     = sbk_hub::slots[$].cycle;
      previous  = 0;
      slot_time = 0;
      foreach (sbk_hub::slots[i]) begin
        if (sbk_hub::slots[i].tag.ctx != 2'd0 || sbk_hub::slots[i].tag.noise) continue;
        if (previous != 0 && sbk_hub::slots[i].cycle - previous > slot_time)
          slot_time = sbk_hub::slots[i].cycle - previous;
        previous = sbk_hub::slots[i].cycle;
      end
      if (slot_time == 0) slot_time = 20000;

      // rounds 0 and 1 just after the bin is offered, the rest spread over it
      if (r < 2) offset = longint'(r);
      else       offset = (slot_time * longint'(r - 2)) / longint'(ROUNDS - 2)
                          + longint'($urandom_range(int'(slot_time / (ROUNDS - 2)), 0));
      wait_until(taken + offset);
      submit_staged(job, setup);
      wait_first_slot(urgent, job.number, 10 * slot_time + 100000, started);
      others = slots_between(urgent, setup, started, 1'b1);
      $display("[%0t] priority_offsets: round %0d at %0d cycles into a slot of %0d, first slot %0d cycles later, %0d other slots",
               $time, r, offset, slot_time, started - setup, others);
      if (others > 1 || started - setup > slot_time) begin
        `SBK_ERROR(("priority_offsets: round %0d submitted %0d cycles into a background slot started %0d cycles later with %0d other slots, one slot is %0d cycles",
                    r, offset, started - setup, others, slot_time));
        show_slots(taken - slot_time, started);
      end
      env.wait_records(1);
      if (last_slot_index(0, background.number) < 0 || first_slot_index(0, background.number) < 0)
        $fatal(1, "priority_offsets: the background job has no slot");
      checks++;
    end
    env.wait_records(1);
    if (background.got[1][7:0] != 8'd40) `SBK_ERROR(("priority_offsets: background committed %0d of 40 bins",
                                                    background.got[1][7:0]));
  endtask

  // ===========================================================================
  // Shares with a full ring and a held context
  // ===========================================================================

  // Windows are checked where every context is backlogged and ready.
  task automatic test_share_hold();
    int              weights[CTX];
    int              expected_owners[$];
    int              observed[$];
    int              low[CTX];
    int              high[CTX];
    int              count[CTX];
    int              remaining[CTX];
    bit              ready[$];
    longint unsigned out_from[2];
    longint unsigned out_to[2];
    longint unsigned began;
    longint unsigned held_from;
    bit [31:0]       value;
    bit [15:0]       head;
    int              windows;
    int              next_submission;

    if (!offload) $fatal(1, "share_hold runs in the offload build");
    weights = '{4, 2, 1, 1};
    env.axi.max_write_latency = 600;
    load_l5();
    for (int c = 0; c < CTX; c++) set_setup(c, weights[c], 1'b0);
    env.rings.setup(0, env.rings.base[0], 1);

    refill_bins  = 12;
    refill_k     = 1;
    refill_pilot = 1'b1;
    for (int n = 0; n < 3; n++)
      for (int c = 0; c < CTX; c++)
        submit_counted(short_job($sformatf("share_hold_c%0d_%0d", c, n), c, refill_bins, refill_k, refill_pilot));
    foreach (refill[c]) refill[c] = 1'b1;
    start_reader();
    began = sbk_hub::core_cycle;
    while (sbk_hub::slots.size() < 160) sched_cycles(1000);

    // ring of context 0 filled, then drained
    out_from[0] = sbk_hub::core_cycle;
    env.rings.reading[0] = 1'b0;
    do begin
      sched_cycles(500);
      env.rings.read_head(0, head);
    end while (16'(head - env.rings.tail[0]) < 16'd2);
    seen_slots_wait(64);
    env.rings.reading[0] = 1'b1;
    out_to[0] = sbk_hub::core_cycle;
    seen_slots_wait(160);

    // context 0 held by a failed ring write, then cleared
    out_from[1] = sbk_hub::core_cycle;
    env.axi.arm_write_error(env.rings.base[0], env.rings.base[0] + 40'(RING_RECORD_BYTES * 2 - 1));
    wait_ring_error(0, 4_000_000, value);
    held_from = sbk_hub::core_cycle;
    lose_record(0);
    submit_counted(short_job("share_hold_c0_lost", 0, refill_bins, refill_k, refill_pilot));
    seen_slots_wait(64);
    env.apb.write_ok(ctx_reg(0, CTX_RING_ERROR), 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h1);
    out_to[1] = sbk_hub::core_cycle;
    seen_slots_wait(160);
    stop_reader();

    // readiness per slot
    foreach (remaining[c]) remaining[c] = 0;
    next_submission = 0;
    foreach (sbk_hub::slots[i]) begin
      bit backlogged;
      while (next_submission < submissions.size() && submissions[next_submission].cycle < sbk_hub::slots[i].cycle) begin
        remaining[submissions[next_submission].ctx] += submissions[next_submission].slots;
        next_submission++;
      end
      backlogged = 1'b1;
      foreach (remaining[c]) backlogged &= (remaining[c] >= ((c == sbk_hub::slots[i].tag.ctx) ? 2 : 1));
      remaining[sbk_hub::slots[i].tag.ctx]--;
      foreach (out_from[k])
        if (sbk_hub::slots[i].cycle >= out_from[k] && sbk_hub::slots[i].cycle <= out_to[k]) backlogged = 1'b0;
      ready.push_back(backlogged);
    end

    drr_sequence(weights, 64 * 8, expected_owners);
    window_range(expected_owners, 64, low, high);
    windows = 0;
    for (int first = 0; first + 64 <= sbk_hub::slots.size(); first++) begin
      bit all_ready;
      all_ready = 1'b1;
      for (int i = first; i < first + 64; i++) all_ready &= ready[i];
      if (!all_ready) continue;
      foreach (count[c]) count[c] = 0;
      for (int i = first; i < first + 64; i++) count[int'(sbk_hub::slots[i].tag.ctx)]++;
      foreach (count[c])
        if (count[c] < low[c] - 1 || count[c] > high[c] + 1)
          `SBK_ERROR(("share_hold: ctx %0d weight %0d took %0d slots in the window from slot %0d, share %0d to %0d",
                      c, weights[c], count[c], first, low[c], high[c]));
      windows++;
    end
    $display("[%0t] share_hold: %0d slots, %0d windows of 64 with every context ready, not ready %0d-%0d and %0d-%0d",
             $time, sbk_hub::slots.size(), windows, out_from[0], out_to[0], out_from[1], out_to[1]);
    if (windows < 64) `SBK_ERROR(("share_hold: only %0d windows with every context ready", windows));
    if (slots_between(0, held_from, out_to[1], 1'b0) > 1)
      `SBK_ERROR(("share_hold: held ctx 0 got %0d slots", slots_between(0, held_from, out_to[1], 1'b0)));
    checks++;
  endtask

  function longint unsigned header_cycle(int ctx, int job, int bin);
    foreach (sbk_hub::plane_headers[i])
      if (sbk_hub::plane_headers[i].tag.ctx == 2'(ctx) && sbk_hub::plane_headers[i].tag.job == 8'(job)
          && !sbk_hub::plane_headers[i].tag.noise && sbk_hub::plane_headers[i].tag.bin == 8'(bin))
        return sbk_hub::plane_headers[i].cycle;
    return 0;
  endfunction

  function longint unsigned commit_cycle(int ctx, int job, int bin);
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(ctx) && sbk_hub::bin_events[i].tag.job == 8'(job)
          && !sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].tag.bin == 8'(bin)
          && sbk_hub::bin_events[i].commit)
        return sbk_hub::bin_events[i].cycle;
    return 0;
  endfunction

  task automatic seen_slots_wait(int count);
    int seen;
    seen = sbk_hub::slots.size();
    while (sbk_hub::slots.size() < seen + count) sched_cycles(500);
  endtask

  // ===========================================================================
  // RING_TAIL and RING_SIZE written between a job end and its ring write
  // ===========================================================================

  // One record is left unread in a ring of two entries. While the next job's
  // last bin runs, software writes RING_TAIL past the head, RING_TAIL back by
  // one, or RING_SIZE down to one entry. The ended job's record is
  // still written at RING_HEAD under the size in force, the unread entry
  // keeps its record (the tail parity is chosen so that it lies elsewhere),
  // and a job submitted after the write gets no slot until the registers are
  // restored. The other contexts keep running.
  task automatic test_ring_tail_rewrite();
    sbk_job          jobs[$];
    sbk_job          prefill;
    sbk_job          job;
    sbk_job          late;
    int              ctx;
    int              writes;
    bit [15:0]       head;
    bit [15:0]       true_tail;
    bit [31:0]       value;
    bit [31:0]       entry[RECORD_WORDS];
    bit [31:0]       again[RECORD_WORDS];
    bit [31:0]       unused;
    bit              error;
    realtime         written;
    realtime         offered;
    longint unsigned written_cycle;
    longint unsigned committed;

    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    if (!offload) capture_slots(ctx, (ctx + 1) % CTX);
    env.rings.setup(ctx, env.rings.base[ctx], 1);
    refill_bins  = 2;
    refill_k     = 2;
    refill_pilot = 1'b0;
    for (int c = 0; c < CTX; c++) begin
      if (c == ctx || (!offload && c != (ctx + 1) % CTX)) continue;
      for (int n = 0; n < 2; n++) submit_counted(short_job($sformatf("tail_other_c%0d_%0d", c, n), c, 2, 2));
      refill[c] = 1'b1;
    end
    start_reader();

    for (int step = 0; step < 3; step++) begin
      // a smaller ring must put the next record on an entry that stays valid
      if (step == 2 && env.rings.tail[ctx][0] == 1'b0) begin
        job = short_job("tail_parity", ctx, 1, 1, 1'b1);
        env.submit_job(job);
        jobs.push_back(job);
        while (job.record_cycle == 0) sched_cycles(500);
      end

      // one unread record in the ring
      env.rings.reading[ctx] = 1'b0;
      prefill = short_job($sformatf("tail_prefill_%0d", step), ctx, 1, 1, 1'b1);
      env.submit_job(prefill);
      jobs.push_back(prefill);
      wait_head_quiet(ctx, env.rings.tail[ctx] + 16'd1);
      env.rings.read_entry(ctx, env.rings.tail[ctx], entry);
      writes    = offload ? ring_writes(ctx) : 0;
      true_tail = env.rings.tail[ctx];

      // The register write starts when the last bin's header reaches the
      // combiner. That bin still has its last inverse frame to issue, so the
      // job cannot end, nor its record arrive, before the write completes.
      job = short_job($sformatf("tail_rewrite_%0d", step), ctx, 1, 1, 1'b1);
      offered = sbk_hub::record_offered[ctx];
      env.submit_job(job);
      jobs.push_back(job);
      while (header_cycle(ctx, job.number, int'(job.cfg.bin_count) - 1) == 0) @(posedge env.sys.core_clk);
      case (step)
        0: env.apb.transfer(1'b1, ctx_reg(ctx, CTX_RING_TAIL), 32'(true_tail + 16'd2 + 16'($urandom_range(8, 1))),
                            unused, error, 1'b1);
        1: env.apb.transfer(1'b1, ctx_reg(ctx, CTX_RING_TAIL), 32'(true_tail - 16'd1), unused, error, 1'b1);
        default: env.apb.transfer(1'b1, ctx_reg(ctx, CTX_RING_SIZE), 32'd0, unused, error, 1'b1);
      endcase
      written       = $realtime;
      written_cycle = sbk_hub::core_cycle;
      if (error) `SBK_ERROR(("ring_tail_rewrite: step %0d write completed with PSLVERR", step));
      late = short_job($sformatf("tail_late_%0d", step), ctx, 1, 1, 1'b1);
      env.submit_job(late);
      jobs.push_back(late);
      sched_cycles(6000);
      committed = commit_cycle(ctx, job.number, int'(job.cfg.bin_count) - 1);
      env.rings.read_head(ctx, head);
      $display("[%0t] ring_tail_rewrite: step %0d, register write completed at cycle %0d, last bin committed at %0d, RING_HEAD %0d",
               $time, step, written_cycle, committed, head);

      // the observed order must be write, job end, record
      if (committed == 0)
        `SBK_ERROR(("ring_tail_rewrite: step %0d, the job's last bin did not commit within 6,000 cycles", step));
      else if (written_cycle >= committed)
        `SBK_ERROR(("ring_tail_rewrite: step %0d, the register write completed at cycle %0d, not before the job end at %0d, so the case was not reached",
                    step, written_cycle, committed));
      if (sbk_hub::record_offered[ctx] != offered && sbk_hub::record_offered[ctx] <= written)
        `SBK_ERROR(("ring_tail_rewrite: step %0d, the record was offered before the register write completed, so the case was not reached",
                    step));

      // the ended job's record is written at the head, or waits, and the
      // unread entry stays
      if (head != true_tail + 16'd1 && head != true_tail + 16'd2)
        `SBK_ERROR(("ring_tail_rewrite: step %0d, RING_HEAD moved from %0d to %0d", step, true_tail + 16'd1, head));
      if (offload && ring_writes(ctx) != writes + int'(head - true_tail - 16'd1))
        `SBK_ERROR(("ring_tail_rewrite: step %0d, %0d ring writes for a RING_HEAD advance of %0d", step,
                    ring_writes(ctx) - writes, head - true_tail - 16'd1));
      env.rings.read_entry(ctx, true_tail, again);
      foreach (again[w])
        if (again[w] !== entry[w]) begin
          `SBK_ERROR(("ring_tail_rewrite: step %0d, unread entry word %0d changed", step, w));
          break;
        end
      if (first_slot_index(ctx, late.number) >= 0)
        `SBK_ERROR(("ring_tail_rewrite: step %0d, a job submitted after the write got a slot with the ring full", step));

      // restored registers let the records through
      env.apb.write_ok(ctx_reg(ctx, CTX_RING_SIZE), 32'd1);
      env.apb.write_ok(ctx_reg(ctx, CTX_RING_TAIL), 32'(true_tail));
      env.apb.read_ok(ctx_reg(ctx, CTX_RING_TAIL), value);
      if (value[15:0] != true_tail)
        `SBK_ERROR(("ring_tail_rewrite: RING_TAIL reads %0d after it was restored to %0d", value[15:0], true_tail));
      env.rings.reading[ctx] = 1'b1;
      while (late.record_cycle == 0) sched_cycles(500);
      checks++;
    end

    stop_reader();
    foreach (jobs[i])
      if (!jobs[i].matched) `SBK_ERROR(("ring_tail_rewrite: %s record differs", jobs[i].name));
    for (int c = 0; c < CTX; c++)
      if (c != ctx && (offload || c == (ctx + 1) % CTX) && matched_records(c) < 2)
        `SBK_ERROR(("ring_tail_rewrite: ctx %0d finished only %0d jobs", c, matched_records(c)));
  endtask

  // ===========================================================================
  // Timeouts against a full ring, an abort and a hold
  // ===========================================================================

  task automatic test_timeout_cases();
    localparam int TIMEOUT_UNITS = 4;
    sbk_job          first;
    sbk_job          job;
    sbk_job          base;
    sbk_job          behind;
    int              ctx;
    int              last;
    int              outcomes[int];
    bit [15:0]       head;
    longint unsigned setup;
    longint unsigned cycle;
    longint unsigned kill_cycle;
    longint unsigned target;
    longint unsigned started;
    longint unsigned error_cycle;
    bit [31:0]       value;
    bit [31:0]       unused;
    bit              error;

    if (!offload) $fatal(1, "timeout_cases runs in the offload build");
    env.axi.min_latency     = 200;
    env.axi.max_latency     = 200;
    env.axi.arready_percent = 100;
    env.axi.rgap_percent    = 0;
    load_l5();
    ctx = $urandom_range(CTX - 1, 0);

    // a job that completes behind a full ring and is read after its timeout
    env.rings.setup(ctx, env.rings.base[ctx], 1);
    env.rings.reading[ctx] = 1'b0;
    set_timeout(ctx, 64);
    first = short_job("full_first", ctx, 1, 1, 1'b1);
    env.submit_job(first);
    job = short_job("full_behind", ctx, 3, 1, 1'b1);
    env.submit_job(job);
    wait_head_quiet(ctx, 16'd1);
    while (last_slot_index(ctx, job.number) < 0
           || sbk_hub::slots[last_slot_index(ctx, job.number)].tag.bin != 8'd2)
      @(posedge env.sys.core_clk);
    env.apb.write_ok(ctx_reg(ctx, CTX_RING_SIZE), 32'd0);
    started = first_slot_cycle(ctx, job.number);
    wait_until(started + 1024 * 66 + 2000);
    if (env.sb.committed_bins(job) != 3)
      `SBK_ERROR(("timeout_cases: the job behind the full ring committed %0d of 3 bins before its timeout",
                  env.sb.committed_bins(job)));
    env.apb.write_ok(ctx_reg(ctx, CTX_RING_SIZE), 32'd1);
    env.rings.reading[ctx] = 1'b1;
    env.wait_records(2);
    if (job.got[0][19:16] != STATUS_OK)
      `SBK_ERROR(("timeout_cases: a job completed behind a full ring ended with status %0d", job.got[0][19:16]));
    checks++;

    // calibration of the timeout kill against the submission
    set_timeout(ctx, TIMEOUT_UNITS);
    base = short_job("timeout_calibration", ctx, 8, 4, 1'b1);
    base.end_status = STATUS_TIMEOUT;
    env.write_descriptor(ctx, base.cfg);
    wait_until(sbk_hub::core_cycle + 1024 - sbk_hub::core_cycle % 1024);
    submit_staged(base, setup);
    last = sbk_hub::kills.size();
    while (!whole_job_killed(ctx, base.number, last)) @(posedge env.sys.core_clk);
    kill_cycle = sbk_hub::core_cycle - setup;
    env.wait_records(1);
    $display("[%0t] timeout_cases: timeout kill %0d cycles after the submission", $time, kill_cycle);

    // aborts placed around the timeout kill
    for (int d = -12; d <= 1; d++) begin
      job = replay_job($sformatf("timeout_abort_%0d", d), base);
      job.end_status     = STATUS_TIMEOUT;
      job.abort_or_flush = 1'b1;
      env.write_descriptor(ctx, job.cfg);
      wait_until(sbk_hub::core_cycle + 1024 - (sbk_hub::core_cycle - setup) % 1024);
      submit_staged(job, setup);
      wait_until(setup + kill_cycle + longint'(d) - 1);
      env.apb.transfer(1'b1, ctx_reg(ctx, CTX_ABORT), 32'($urandom), unused, error, 1'b1);
      cycle = env.apb.setup_cycle;
      env.wait_records(1);
      if (job.got[0][19:16] == STATUS_FLUSHED)
        `SBK_ERROR(("timeout_cases: a running job ended FLUSHED by an abort near its timeout"));
      $display("[%0t] timeout_cases: ABORT %0d cycles from the timeout kill, status %0d",
               $time, longint'(cycle + 1) - longint'(setup + kill_cycle), job.got[0][19:16]);
      if (job.got[0][19:16] == STATUS_ABORTED && outcomes.exists(int'(STATUS_TIMEOUT)))
        `SBK_ERROR(("timeout_cases: an abort %0d cycles from the timeout gave ABORTED after an earlier one gave TIMEOUT", d));
      if (!outcomes.exists(int'(job.got[0][19:16]))) outcomes[int'(job.got[0][19:16])] = 0;
      outcomes[int'(job.got[0][19:16])]++;
    end
    $display("[%0t] timeout_cases: %0d ABORTED, %0d TIMEOUT", $time,
             outcomes.exists(int'(STATUS_ABORTED)) ? outcomes[int'(STATUS_ABORTED)] : 0,
             outcomes.exists(int'(STATUS_TIMEOUT)) ? outcomes[int'(STATUS_TIMEOUT)] : 0);

    // the context still runs a job after them
    set_timeout(ctx, 0);
    job = short_job("after_abort_timeout", ctx, 1, 1, 1'b1);
    env.submit_job(job);
    env.wait_records(1);
    checks++;

    // a timeout while the context is held by a failed ring write
    env.axi.max_write_latency = 600;
    env.axi.bvalid_percent    = 20;
    set_timeout(ctx, TIMEOUT_UNITS);
    env.axi.arm_write_error(env.rings.base[ctx], env.rings.base[ctx] + 40'(RING_RECORD_BYTES * 2 - 1));
    first = short_job("held_lost", ctx, 1, 1, 1'b1);
    env.submit_job(first);
    behind = short_job("held_timeout", ctx, 8, 4, 1'b1);
    behind.end_status = STATUS_TIMEOUT;
    env.submit_job(behind);
    wait_ring_error(ctx, 4_000_000, value);
    error_cycle = sbk_hub::core_cycle;
    lose_record(ctx);
    started = first_slot_cycle(ctx, behind.number);
    if (started == 0 || started > error_cycle)
      `SBK_ERROR(("timeout_cases: the job behind the failed write had not begun when the context was held"));
    wait_until(error_cycle + 1024 * (TIMEOUT_UNITS + 2));
    if (slots_between(ctx, error_cycle, sbk_hub::core_cycle, 1'b0) != 0)
      `SBK_ERROR(("timeout_cases: the held context got a slot"));
    env.rings.read_head(ctx, head);
    if (head != env.rings.head[ctx])
      `SBK_ERROR(("timeout_cases: RING_HEAD moved from %0d to %0d while the context was held", env.rings.head[ctx], head));
    env.apb.write_ok(ctx_reg(ctx, CTX_RING_ERROR), 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'(1 << ctx));
    env.wait_records(1);
    set_timeout(ctx, 0);
    job = short_job("after_hold", ctx, 1, 1, 1'b1);
    env.submit_job(job);
    env.wait_records(1);
    checks++;
  endtask

  function bit whole_job_killed(int ctx, int job, int from);
    for (int i = from; i < sbk_hub::kills.size(); i++)
      if (sbk_hub::kills[i].whole_job && sbk_hub::kills[i].tag.ctx == 2'(ctx) && sbk_hub::kills[i].tag.job == 8'(job))
        return 1'b1;
    return 1'b0;
  endfunction

  // RING_HEAD reaching a value without reading the ring
  task automatic wait_head_quiet(int ctx, bit [15:0] head);
    bit [15:0] value;
    do begin
      sched_cycles(200);
      env.rings.read_head(ctx, value);
    end while (value != head);
  endtask

  // ===========================================================================
  // Jobs ended before their noise pass commits
  // ===========================================================================

  // Each record is checked word for word, and words 2 and 3 hold zero
  // because the noise mean and threshold never committed.
  task automatic test_noise_pass_end();
    sbk_job          job;
    sbk_tag_t        tag;
    int              ctx;
    int              noise_slot;
    longint unsigned aborted;

    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    if (!offload) capture_slots(ctx, (ctx + 1) % CTX);

    // abort during the noise pass
    job = short_job("noise_abort", ctx, 3, 4);
    job.end_status = STATUS_ABORTED;
    env.submit_job(job);
    noise_slot = -1;
    while (noise_slot < 0) begin
      @(posedge env.sys.core_clk);
      noise_slot = first_slot_index(ctx, job.number);
    end
    sched_cycles($urandom_range(300, 0));
    abort_context(ctx, aborted);
    env.wait_records(1);
    noise_record_check(job, STATUS_ABORTED);

    // timeout before the noise pass commits
    set_timeout(ctx, 1);
    job = short_job("noise_timeout", ctx, 3, 4);
    job.end_status = STATUS_TIMEOUT;
    env.submit_job(job);
    env.wait_records(1);
    noise_record_check(job, STATUS_TIMEOUT);
    set_timeout(ctx, 0);

    // read error during the noise pass
    if (offload) begin
      job = short_job("noise_axi_error", ctx, 3, 4);
      job.expect_axi_error = 1'b1;
      job.fail_bin         = 0;
      tag       = '0;
      tag.ctx   = 2'(ctx);
      tag.job   = 8'(env.next_job[ctx]);
      tag.noise = 1'b1;
      env.axi.arm_error(tag);
      env.submit_job(job);
      env.wait_records(1);
      if (!env.axi.injected) `SBK_ERROR(("noise_pass_end: no noise-pass burst was read, so no error was injected"));
      noise_record_check(job, STATUS_AXI_ERROR);
    end

    // the context runs on
    job = short_job("noise_after", ctx, 2, 4);
    env.submit_job(job);
    env.wait_records(1);
    checks++;
  endtask

  function void noise_record_check(sbk_job job, sbk_status_e status);
    if (sbk_scoreboard::noise_committed(job))
      `SBK_ERROR(("noise_pass_end: %s committed its noise pass, so the case was not reached", job.name));
    if (job.got[0][19:16] != status || job.got[1] != 32'd0 || job.got[2] != 32'd0 || job.got[3] != 32'd0)
      `SBK_ERROR(("noise_pass_end: %s record words 0 to 3 are 0x%08h 0x%08h 0x%08h 0x%08h, expected status %0d and zeros",
                  job.name, job.got[0], job.got[1], job.got[2], job.got[3], status));
    checks++;
  endfunction

  // ===========================================================================
  // Counter clear at offsets of a ring write
  // ===========================================================================

  // Writes run with fixed timing, so a calibration job gives the record's
  // offer and the end of its ring write after the submission. Each later
  // job places a CONTROL clear at one offset, and the counters must read as
  // if the clear came first whenever it is not later than the write's end.
  task automatic test_counter_clear();
    sbk_job          base;
    sbk_job          job;
    int              ctx;
    int              offsets[$];
    longint unsigned setup;
    longint          offer;
    longint          length;
    realtime         clear_at;
    realtime         taken;
    realtime         response;
    longint          clear_cycle;
    longint          end_cycle;
    bit [31:0]       unused;
    bit              error;
    bit              counted;
    bit [31:0]       value;
    bit [31:0]       expected[5];
    bit [15:0]       addresses[5];

    load_l5();
    measure_period();
    ctx = $urandom_range(CTX - 1, 0);
    if (!offload) capture_slots(ctx, (ctx + 1) % CTX);
    if (offload) begin
      env.axi.min_latency       = 200;
      env.axi.max_latency       = 200;
      env.axi.arready_percent   = 100;
      env.axi.rgap_percent      = 0;
      env.axi.awready_percent   = 100;
      env.axi.wready_percent    = 100;
      env.axi.max_write_latency = 1;
      env.axi.bvalid_percent    = 100;
    end
    addresses = '{CTX_RECORD_COUNT, CTX_SLOT_COUNT, CTX_BIN_COUNT, CTX_HYPOTHESES, CTX_ACCESSES};
    if (offload)
      fork
        forever begin
          @(posedge env.sys.core_clk);
          if (env.axi.vif.bvalid === 1'b1 && env.axi.vif.bready === 1'b1) response = $realtime;
        end
      join_none

    // two calibration jobs, the second one timed
    for (int n = 0; n < 2; n++) begin
      base = short_job($sformatf("clear_calibration_%0d", n), ctx, 1, 1, 1'b1);
      env.write_descriptor(ctx, base.cfg);
      submit_staged(base, setup);
      env.wait_records(1);
    end
    offer  = longint'(sbk_hub::record_offered[ctx] / core_period) - longint'(setup);
    length = longint'((sbk_hub::record_taken[ctx] - sbk_hub::record_offered[ctx]) / core_period);
    $display("[%0t] counter_clear: record offered %0d cycles after the submission, ring write of %0d cycles",
             $time, offer, length);
    offsets = '{0, 1, 2};
    offsets.push_back(int'(length / 2));
    offsets.push_back(int'(length) - 1);
    offsets.push_back(int'(length));
    offsets.push_back(int'(length) + 1);
    offsets.push_back(int'(length) + 4);

    foreach (offsets[i]) begin
      if (offload) job = replay_job($sformatf("clear_%0d", offsets[i]), base);
      else         job = short_job($sformatf("clear_%0d", offsets[i]), ctx, 1, 1, 1'b1);
      env.write_descriptor(ctx, job.cfg);
      taken = sbk_hub::record_taken[ctx];
      submit_staged(job, setup);
      wait_until(setup + longint'(offer) + longint'(offsets[i]) - 64'd2);
      clear_at = $realtime + core_period;
      env.apb.transfer(1'b1, REG_CONTROL, 32'h100 | 32'(1 << ctx), unused, error, 1'b1);
      while (sbk_hub::record_taken[ctx] == taken) @(posedge env.sys.core_clk);
      repeat (4) @(posedge env.sys.core_clk);

      clear_cycle = longint'((clear_at - sbk_hub::record_offered[ctx]) / core_period);
      end_cycle   = longint'((sbk_hub::record_taken[ctx] - sbk_hub::record_offered[ctx]) / core_period);
      counted     = (clear_cycle <= end_cycle);
      foreach (expected[a]) expected[a] = '0;
      env.record_count[ctx] = counted ? 0 : -1;
      env.lost_records[ctx] = 0;
      env.wait_records(1);
      if (counted) begin
        expected[0] = 32'd1;
        expected[2] = 32'(job.got[1][7:0]);
        expected[3] = job.got[5];
        expected[4] = job.got[6];
      end
      foreach (addresses[a]) begin
        env.apb.read_ok(ctx_reg(ctx, addresses[a]), value);
        if (value !== expected[a])
          `SBK_ERROR(("counter_clear: clear in cycle %0d of a ring write ending in cycle %0d, counter 0x%03h reads %0d, expected %0d",
                      clear_cycle, end_cycle, addresses[a], value, expected[a]));
      end
      $display("[%0t] counter_clear: clear in cycle %0d of the ring write, write ended in cycle %0d (response in cycle %0d), %s",
               $time, clear_cycle, end_cycle, offload ? longint'((response - sbk_hub::record_offered[ctx]) / core_period) : -1,
               counted ? "event counted after the clear" : "cleared after the event");
      checks++;
    end
  endtask
