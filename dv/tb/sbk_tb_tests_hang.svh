// =============================================================================
// sbk_tb_tests_hang.svh : kills against another context's job start
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam int HANG_LIMIT   = 60000;
  localparam int TIMEOUT_TICK = 1024;

  // Every context at weight 1 with no priority, rings of 16 entries
  task automatic flat_contexts();
    env.software_setup(4);
    for (int c = 0; c < CTX; c++) set_setup(c, 1, 1'b0);
    load_l5();
  endtask

  // Fixed read timing and ring writes, so that runs repeat
  function void fixed_axi_timing();
    int latency;
    if (!$value$plusargs("SBK_READ_LATENCY=%d", latency)) latency = 200;
    env.axi.min_latency       = latency;
    env.axi.max_latency       = latency;
    env.axi.arready_percent   = 100;
    env.axi.rgap_percent      = 0;
    env.axi.awready_percent   = 100;
    env.axi.wready_percent    = 100;
    env.axi.bvalid_percent    = 100;
    env.axi.max_write_latency = 1;
  endfunction

  // First read burst of a snapshot seen at the AXI port, or 0
  longint unsigned first_read;

  task automatic watch_first_read(bit [39:0] low, bit [39:0] high, longint unsigned limit);
    longint unsigned began;
    began      = sbk_hub::core_cycle;
    first_read = 0;
    while (first_read == 0 && sbk_hub::core_cycle - began < limit) begin
      @(posedge env.sys.core_clk);
      if (env.axi.vif.arvalid === 1'b1 && env.axi.vif.arready === 1'b1
          && env.axi.vif.araddr >= low && env.axi.vif.araddr < high)
        first_read = sbk_hub::core_cycle;
    end
  endtask

  // First kill of a job from a cycle on, whole or from a bin on unless
  // whole_only is set, or 0
  function longint unsigned job_kill_cycle(int ctx, int job, longint unsigned from_cycle, bit whole_only = 1'b0);
    foreach (sbk_hub::kills[i])
      if (sbk_hub::kills[i].cycle >= from_cycle && (sbk_hub::kills[i].whole_job || !whole_only)
          && sbk_hub::kills[i].tag.ctx == 2'(ctx) && sbk_hub::kills[i].tag.job == 8'(job))
        return sbk_hub::kills[i].cycle;
    return 0;
  endfunction

  // Records of the given jobs, or a hang once no record comes within the
  // limit. The stuck contexts are then aborted to free the engine.
  task automatic wait_jobs_or_hang(sbk_job jobs[$], longint unsigned limit, output bit hung);
    sbk_job          job;
    int              ctx;
    longint unsigned unused;

    hung = 1'b0;
    forever begin
      bit open;
      open = 1'b0;
      foreach (jobs[j]) open |= !jobs[j].matched && jobs[j].record_cycle == 0;
      if (!open || env.sb.outstanding() == 0) return;
      env.rings.wait_any(limit, ctx);
      if (ctx >= 0) begin
        env.wait_record(job);
        continue;
      end
      hung = 1'b1;
      `SBK_ERROR(("%s: no record within %0d core cycles, %0d jobs outstanding", name, limit, env.sb.outstanding()));
      foreach (jobs[j])
        if (jobs[j].record_cycle == 0) begin
          jobs[j].abort_or_flush = 1'b1;
          jobs[j].end_status     = STATUS_ABORTED;
          abort_context(jobs[j].ctx, unused);
        end
      env.wait_records(env.sb.outstanding());
      return;
    end
  endtask

  // ===========================================================================
  // Two aborts as a third context's job starts
  // ===========================================================================

  // Context 0 holds a two-bin and a one-bin job and context 1 a two-bin job,
  // all pilot mode at K = 1. Both contexts are aborted in consecutive APB
  // transfers a few cycles after context 1's noise pass takes its slot, and
  // a one-bin job is submitted to context 2 seven cycles (+SBK_SUBMIT_GAP)
  // after the ring write of the round's third record. Each round places the
  // aborts one cycle later.
  task automatic test_abort_pair_start();
    sbk_job          jobs[$];
    sbk_job          later;
    int              first_delay;
    int              last_delay;
    int              gap;
    longint unsigned noise_slot;
    longint unsigned setup[2];
    longint unsigned submitted;
    longint unsigned unused;

    if (!offload) $fatal(1, "abort_pair_start runs in the offload build");
    if (!$value$plusargs("SBK_ABORT_FIRST=%d", first_delay)) first_delay = 0;
    if (!$value$plusargs("SBK_ABORT_LAST=%d", last_delay)) last_delay = 7;
    if (!$value$plusargs("SBK_SUBMIT_GAP=%d", gap)) gap = 7;
    fixed_axi_timing();
    flat_contexts();

    for (int delay = first_delay; delay <= last_delay; delay++) begin
      jobs.delete();
      jobs.push_back(short_job($sformatf("pair_%0d_c0_0", delay), 0, 2, 1, 1'b1));
      jobs.push_back(short_job($sformatf("pair_%0d_c0_1", delay), 0, 1, 1, 1'b1));
      jobs.push_back(short_job($sformatf("pair_%0d_c1_0", delay), 1, 2, 1, 1'b1));
      jobs[0].end_status = STATUS_ABORTED;
      jobs[1].end_status = STATUS_FLUSHED;
      jobs[2].end_status = STATUS_ABORTED;
      later = short_job($sformatf("pair_%0d_c2", delay), 2, 1, 1, 1'b1);
      foreach (jobs[j]) env.submit_job(jobs[j]);
      env.write_descriptor(2, later.cfg);

      // both aborts just after context 1's noise-pass slot
      wait_first_slot(1, jobs[2].number, 400000, noise_slot);
      wait_until(noise_slot + longint'(delay));
      abort_staged(0, setup[0]);
      abort_staged(1, setup[1]);

      // context 2 right after the third record's ring write
      while (ring_writes(0) < 2 * (delay - first_delay + 1) || ring_writes(1) < delay - first_delay + 1)
        @(posedge env.sys.core_clk);
      repeat (gap) @(posedge env.sys.core_clk);
      submit_staged(later, submitted);
      jobs.push_back(later);
      $display("[%0t] abort_pair_start: noise slot of ctx 1 at %0d, ABORT setups at +%0d and +%0d, ctx 2 SUBMIT at +%0d",
               $time, noise_slot, setup[0] - noise_slot, setup[1] - noise_slot, submitted - noise_slot);
      show_timeline(jobs[0].submit_cycle, submitted);

      // a hang stops here, at the watchdog
      env.wait_records(4);
      foreach (jobs[j]) begin
        if (!jobs[j].matched)
          `SBK_ERROR(("abort_pair_start: round %0d, record of %s differs from the model", delay, jobs[j].name));
        if (jobs[j].got[0][19:16] != jobs[j].end_status)
          `SBK_ERROR(("abort_pair_start: round %0d, %s ended with status %0d, expected %0d", delay, jobs[j].name,
                      jobs[j].got[0][19:16], jobs[j].end_status));
      end
      $display("[%0t] abort_pair_start: round %0d, ctx 2 record %0d cycles after its submission", $time, delay,
               later.record_cycle - submitted);
      checks++;
    end
  endtask

  // ===========================================================================
  // Kill of one context against another context's noise-pass start
  // ===========================================================================

  // Context 0 runs a two-bin pilot job that an abort, a timeout of one unit
  // or a read error on bin 1 ends. A one-bin pilot job of context 1 is
  // submitted at each offset of a range around the kill, which moves its
  // noise pass from before the kill to after the killed frames have
  // drained. The offset runs from the kill on kill_bus to the SUBMIT's
  // setup cycle, and a measured offset other than the planned one fails the
  // round. Both records are compared with the model, and a job with no
  // record within the limit is a hang. Its context is then aborted so that
  // the sweep goes on.
  //
  // The kill must repeat cycle for cycle in every replay. The AXI timing and
  // the beat of the read error are therefore fixed, and every replay submits
  // the victim at the calibration's phase of the 1,024-cycle timeout tick.
  //
  // One APB master cannot place every offset before an abort. The SUBMIT
  // must reach its PREADY by the ABORT's setup cycle, and a SUBMIT after the
  // ABORT starts no earlier than the ABORT's PREADY. A calibration replay
  // measures both transfers, and the offsets in between are left out of the
  // plan. At the layout size they run from 26 to 6 cycles before the kill,
  // so an abort is swept up to 27 cycles before its kill and from 5 cycles
  // before it on. A timeout or read error leaves no gap.
  task automatic test_kill_before_start();
    sbk_job          victim;
    sbk_job          starter;
    sbk_job          jobs[$];
    string           kind;
    int              planned[$];
    int              offsets[$];
    int              first_offset;
    int              last_offset;
    int              step;
    int              fine_first;
    int              fine_last;
    int              kill_after;
    int              hangs[$];
    int              landing;
    int              landing_low;
    int              landing_high;
    int              measured;
    int              unplaced_first;
    int              unplaced_last;
    longint unsigned phase;
    longint unsigned first;
    longint unsigned kill_offset;
    longint unsigned abort_delay;
    longint unsigned abort_length;
    longint unsigned submit_length;
    longint unsigned abort_cycle;
    longint unsigned submit_cycle;
    longint unsigned killed;
    longint unsigned aborted;
    longint unsigned setup;
    bit              hung;

    if (!offload) $fatal(1, "kill_before_start runs in the offload build");
    if (!$value$plusargs("SBK_KILL_KIND=%s", kind)) kind = "abort";
    if (!$value$plusargs("SBK_START_FIRST=%d", first_offset)) first_offset = -200;
    if (!$value$plusargs("SBK_START_LAST=%d", last_offset)) last_offset = 1200;
    if (!$value$plusargs("SBK_START_STEP=%d", step)) step = 16;
    if (!$value$plusargs("SBK_FINE_FIRST=%d", fine_first)) fine_first = 0;
    if (!$value$plusargs("SBK_FINE_LAST=%d", fine_last)) fine_last = -1;
    if (!$value$plusargs("SBK_KILL_AFTER=%d", kill_after)) kill_after = 1500;
    if (!(kind inside {"abort", "timeout", "axi_error"})) $fatal(1, "kill_before_start: unknown kill %s", kind);
    for (int d = first_offset; d <= last_offset; d += step) planned.push_back(d);
    for (int d = fine_first; d <= fine_last; d++) planned.push_back(d);

    fixed_axi_timing();
    flat_contexts();
    if (kind == "timeout") set_timeout(0, 1);

    victim  = short_job("start_victim", 0, 2, 1, 1'b1);
    starter = short_job("start_job", 1, 1, 1, 1'b1);
    if (kind == "axi_error") env.axi.error_beat = $urandom_range(15, 0);

    // calibration: the victim alone, then for an abort the starter's SUBMIT
    // length 200 cycles ahead of the ABORT
    phase = 0;
    kill_start_round("start_calibration", kind, victim, null, jobs, phase, first);
    if (kind == "abort") begin
      wait_until(first + longint'(kill_after));
      abort_staged(0, aborted);
      abort_length = env.apb.ready_cycle - aborted;
    end
    while (job_kill_cycle(0, jobs[0].number, first) == 0) @(posedge env.sys.core_clk);
    killed      = job_kill_cycle(0, jobs[0].number, first);
    kill_offset = killed - first;
    env.wait_records(1);
    $display("[%0t] kill_before_start: %s kill %0d cycles after the victim's first slot", $time, kind, kill_offset);

    unplaced_first = 1;
    unplaced_last  = 0;
    if (kind == "abort") begin
      abort_delay = killed - aborted;
      kill_start_round("start_submit_length", kind, victim, starter, jobs, phase, first);
      wait_until(first + longint'(kill_after) - 200);
      send_submit(jobs[1], setup);
      submit_length = env.apb.ready_cycle - setup;
      wait_until(first + longint'(kill_after));
      abort_staged(0, aborted);
      check_accepted(jobs[1]);
      env.wait_records(2);
      killed = job_kill_cycle(0, jobs[0].number, first);
      if (killed - first != kill_offset || aborted - first != longint'(kill_after))
        `SBK_ERROR(("kill_before_start: calibration kill %0d cycles after the first slot and ABORT at %0d, expected %0d and %0d",
                    killed - first, aborted - first, kill_offset, kill_after));
      unplaced_first = -int'(abort_delay + submit_length) + 1;
      unplaced_last  = int'(abort_length) - int'(abort_delay) - 1;
      $display("[%0t] kill_before_start: kill %0d cycles after the ABORT's setup, ABORT %0d and SUBMIT %0d cycles to PREADY, offsets %0d to %0d left out",
               $time, abort_delay, abort_length, submit_length, unplaced_first, unplaced_last);
    end
    foreach (planned[p])
      if (planned[p] < unplaced_first || planned[p] > unplaced_last) offsets.push_back(planned[p]);

    landing_low  = 1 << 30;
    landing_high = -(1 << 30);
    foreach (offsets[round]) begin
      kill_start_round($sformatf("start_%0d", offsets[round]), kind, victim, starter, jobs, phase, first);
      fork
        watch_first_read(jobs[1].cfg.base, jobs[1].cfg.base + 40'(jobs[1].cfg.length), 64'(HANG_LIMIT));
      join_none

      // the starter's SUBMIT and the ABORT in the order of their cycles
      abort_cycle  = first + longint'(kill_after);
      submit_cycle = first + kill_offset + longint'(offsets[round]);
      if (kind == "abort" && abort_cycle <= submit_cycle) begin
        wait_until(abort_cycle);
        abort_staged(0, aborted);
      end
      wait_until(submit_cycle);
      send_submit(jobs[1], setup);
      if (kind == "abort" && abort_cycle > submit_cycle) begin
        wait_until(abort_cycle);
        abort_staged(0, aborted);
      end
      check_accepted(jobs[1]);
      wait_jobs_or_hang(jobs, HANG_LIMIT, hung);

      killed   = job_kill_cycle(0, jobs[0].number, first);
      measured = int'(longint'(setup) - longint'(killed));
      $display("[%0t] kill_before_start: offset %0d, SUBMIT %0d cycles from the %s kill, first noise-pass read %0d cycles after it%s",
               $time, offsets[round], measured, kind, longint'(first_read) - longint'(killed), hung ? ", no record" : "");
      if (killed == 0)
        `SBK_ERROR(("kill_before_start: offset %0d, the victim's job was not killed", offsets[round]));
      else if (measured != offsets[round])
        `SBK_ERROR(("kill_before_start: SUBMIT %0d cycles from the kill, planned %0d", measured, offsets[round]));
      if (kind == "abort" && aborted != abort_cycle)
        `SBK_ERROR(("kill_before_start: offset %0d, ABORT %0d cycles late", offsets[round], aborted - abort_cycle));
      if (hung) begin
        hangs.push_back(offsets[round]);
        show_timeline(killed - 200, killed + 3000);
      end else begin
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("kill_before_start: offset %0d, record of %s differs from the model", offsets[round],
                        jobs[j].name));
        if (jobs[1].got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("kill_before_start: offset %0d, the starting job ended with status %0d", offsets[round],
                      jobs[1].got[0][19:16]));
      end
      if (first_read != 0 && killed != 0) begin
        landing = int'(longint'(first_read) - longint'(killed));
        if (landing < landing_low) landing_low = landing;
        if (landing > landing_high) landing_high = landing;
      end
      if (kind == "axi_error" && !env.axi.injected)
        `SBK_ERROR(("kill_before_start: offset %0d, no burst of bin 1 was read, so no error was injected",
                    offsets[round]));
      checks++;
    end

    $display("[%0t] kill_before_start: %s, %0d offsets, first noise-pass reads from %0d to %0d cycles after the kill, %0d hangs",
             $time, kind, offsets.size(), landing_low, landing_high, hangs.size());
    foreach (hangs[h])
      `SBK_ERROR(("kill_before_start: no record with the SUBMIT %0d cycles from the %s kill", hangs[h], kind));
  endtask

  // Replays of the victim and the staged starter. The victim's SUBMIT waits
  // for the first round's phase of the timeout tick, and its first slot is
  // returned.
  task automatic kill_start_round(string label, string kind, sbk_job victim, sbk_job starter, ref sbk_job jobs[$],
                                  ref longint unsigned phase, output longint unsigned first);
    sbk_tag_t        error_tag;
    longint unsigned setup;

    jobs.delete();
    jobs.push_back(replay_job({label, "_victim"}, victim));
    if (kind == "abort") jobs[0].end_status = STATUS_ABORTED;
    else if (kind == "timeout") jobs[0].end_status = STATUS_TIMEOUT;
    else begin
      jobs[0].expect_axi_error = 1'b1;
      jobs[0].fail_bin         = 1;
      error_tag     = '0;
      error_tag.ctx = 2'd0;
      error_tag.job = 8'(env.next_job[0]);
      error_tag.bin = 8'd1;
      env.axi.arm_error(error_tag);
    end
    if (starter != null) begin
      jobs.push_back(replay_job({label, "_job"}, starter));
      env.write_descriptor(1, jobs[1].cfg);
    end

    env.write_descriptor(0, jobs[0].cfg);
    if (phase != 0)
      while ((sbk_hub::core_cycle - phase) % TIMEOUT_TICK != 0) @(posedge env.sys.core_clk);
    send_submit(jobs[0], setup);
    if (phase == 0) phase = setup;
    check_accepted(jobs[0]);
    wait_first_slot(0, jobs[0].number, 400000, first, jobs[0].submit_cycle);
  endtask

  // ===========================================================================
  // Kill inside a starved forward frame
  // ===========================================================================

  // Context 0's one-bin pilot job gets the data of its first few bursts
  // and then none until its abort, so the forward frame of its noise pass
  // waits inside the FFT for wipe samples. Context 1's one-bin pilot job
  // waits behind it with fast reads and takes its noise pass as the killed
  // frame is filled with zeros. Each round replays both jobs with the abort
  // one step later after the victim's first read burst. Both records are
  // compared with the model, and a job with no record within the limit is a
  // hang.
  task automatic test_starved_kill();
    sbk_job          victim;
    sbk_job          starter;
    sbk_job          jobs[$];
    int              first_delay;
    int              last_delay;
    int              step;
    int              hold_after;
    int              latency;
    int              hangs[$];
    bit [39:0]       low;
    bit [39:0]       high;
    longint unsigned victim_read;
    longint unsigned killed;
    longint unsigned starter_slot;
    longint unsigned setup;
    longint unsigned unused;
    bit              hung;

    if (!offload) $fatal(1, "starved_kill runs in the offload build");
    if (!$value$plusargs("SBK_KILL_FIRST=%d", first_delay)) first_delay = 1100;
    if (!$value$plusargs("SBK_KILL_LAST=%d", last_delay)) last_delay = 1900;
    if (!$value$plusargs("SBK_KILL_STEP=%d", step)) step = 100;
    if (!$value$plusargs("SBK_HOLD_AFTER=%d", hold_after)) hold_after = 2;
    fixed_axi_timing();
    if (!$value$plusargs("SBK_READ_LATENCY=%d", latency)) begin
      env.axi.min_latency = 20;
      env.axi.max_latency = 20;
    end
    flat_contexts();

    victim  = short_job("starved_victim", 0, 1, 1, 1'b1);
    starter = short_job("starved_starter", 1, 1, 1, 1'b1);
    low     = {victim.cfg.base[39:8], 8'h00};
    high    = victim.cfg.base + 40'(victim.cfg.length);

    for (int delay = first_delay; delay <= last_delay; delay += step) begin
      jobs.delete();
      jobs.push_back(replay_job($sformatf("starved_%0d_victim", delay), victim));
      jobs.push_back(replay_job($sformatf("starved_%0d_starter", delay), starter));
      jobs[0].end_status = STATUS_ABORTED;

      // victim with its reads held, then the starter queued behind it
      env.axi.hold_range(low, high, hold_after);
      fork
        watch_first_read(low, high, 64'(HANG_LIMIT));
      join_none
      env.submit_job(jobs[0]);
      wait_first_slot(0, jobs[0].number, 400000, unused);
      env.submit_job(jobs[1]);
      while (first_read == 0) @(posedge env.sys.core_clk);
      victim_read = first_read;

      // abort, then the held data
      wait_until(victim_read + longint'(delay));
      abort_staged(0, setup);
      env.axi.release_hold();
      wait_jobs_or_hang(jobs, HANG_LIMIT, hung);

      killed       = job_kill_cycle(0, jobs[0].number, victim_read);
      starter_slot = first_slot_cycle(1, jobs[1].number);
      $display("[%0t] starved_kill: ABORT setup %0d cycles after the victim's first read, kill at %0d, starter's slot %0d cycles after it%s",
               $time, longint'(setup) - longint'(victim_read), killed,
               longint'(starter_slot) - longint'(killed), hung ? ", no record" : "");
      if (killed == 0) `SBK_ERROR(("starved_kill: delay %0d, the victim's job was not killed", delay));
      if (hung) begin
        hangs.push_back(delay);
        show_timeline(killed - 200, killed + 3000);
      end else begin
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("starved_kill: delay %0d, record of %s differs from the model", delay, jobs[j].name));
        if (jobs[1].got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("starved_kill: delay %0d, the starting job ended with status %0d", delay,
                      jobs[1].got[0][19:16]));
      end
      checks++;
    end

    foreach (hangs[h])
      `SBK_ERROR(("starved_kill: no record with the ABORT %0d cycles after the victim's first read", hangs[h]));
  endtask

  // First signal frame of a job at the FFT input from a cycle on. A job
  // that ends first, or no frame within the limit, is an error.
  task automatic wait_signal_frame(sbk_job job, longint unsigned from_cycle, output longint unsigned cycle);
    int index;
    index = 0;
    wait_until(from_cycle);
    forever begin
      for (; index < sbk_hub::fft_frames.size(); index++)
        if (sbk_hub::fft_frames[index].cycle >= from_cycle && sbk_hub::fft_frames[index].kind == FRAME_SIGNAL
            && sbk_hub::fft_frames[index].tag.ctx == 2'(job.ctx)
            && sbk_hub::fft_frames[index].tag.job == 8'(job.number)) begin
          cycle = sbk_hub::fft_frames[index].cycle;
          return;
        end
      if (last_bin_commit(job) != 0 || job_kill_cycle(job.ctx, job.number, job.submit_cycle, 1'b1) != 0
          || sbk_hub::core_cycle - from_cycle > 64'(HANG_LIMIT)) begin
        `SBK_ERROR(("%s: no signal frame of %s from cycle %0d on", name, job.name, from_cycle));
        cycle = sbk_hub::core_cycle;
        return;
      end
      @(posedge env.sys.core_clk);
    end
  endtask

  // Cycle of the last beat of a frame at the FFT input, or 0 while the
  // frame is still open
  function longint unsigned frame_end(longint unsigned start);
    longint unsigned left;
    longint unsigned from;
    left = FRAME_CYCLES;
    foreach (sbk_hub::fft_busy[i]) begin
      if (sbk_hub::fft_busy[i].last < start) continue;
      from = (sbk_hub::fft_busy[i].first > start) ? sbk_hub::fft_busy[i].first : start;
      if (sbk_hub::fft_busy[i].last - from + 1 >= left) return from + left - 1;
      left -= sbk_hub::fft_busy[i].last - from + 1;
    end
    return 0;
  endfunction

  // The signal frame at the FFT input in the cycle of a kill is killed, the
  // starter's first burst is requested before that frame's last beat, and
  // the starter's first frame is the next one at the FFT input
  function bit read_during_fill(sbk_job starter, longint unsigned killed, output longint unsigned frame_start,
                                output longint unsigned frame_last);
    int index;
    index       = -1;
    frame_start = 0;
    frame_last  = 0;
    foreach (sbk_hub::fft_frames[i])
      if (sbk_hub::fft_frames[i].cycle <= killed) index = i;
    if (index < 0 || index + 1 >= sbk_hub::fft_frames.size() || sbk_hub::fft_frames[index].kind != FRAME_SIGNAL)
      return 1'b0;
    frame_start = sbk_hub::fft_frames[index].cycle;
    frame_last  = frame_end(frame_start);
    return frame_last >= killed && sbk_hub::killed_within(sbk_hub::fft_frames[index].tag, frame_start, frame_last)
        && first_read != 0 && first_read <= frame_last
        && sbk_hub::fft_frames[index + 1].tag.ctx == 2'(starter.ctx)
        && sbk_hub::fft_frames[index + 1].tag.job == 8'(starter.number);
  endfunction

  // ===========================================================================
  // Random kills against other contexts' job starts
  // ===========================================================================

  // Each round draws the contexts' weights and priority bits and the read
  // latency again, and submits short pilot and dual jobs (K of 1 or 2, one
  // or two bins). One context's job is then ended by an abort, a timeout or
  // a read error. An abort falls in the first 400 cycles of one of the
  // job's signal frames at the FFT input. Another context's job is submitted
  // from 100 cycles before to 100 after an abort, or up to 200 after the kill
  // of a timeout or read error. A SUBMIT drawn less than about 20 cycles
  // ahead of the abort delays the ABORT until its status has been read. The
  // starter's first read waits until the drawn weights and priorities serve
  // its context, from a few tens to tens of thousands of cycles after the
  // kill. In half the rounds with an abort, a third context is aborted in
  // the next APB transfer. Every record is compared with the model, and a
  // round with no record within the limit is a hang.
  //
  // An abort or read error must kill the victim. A timeout may miss it only
  // when its last bin commits within 1024 (TIMEOUT + 1) cycles of its first
  // slot. Each round also reports whether the starter's first read came
  // before the last beat of a frame killed at the FFT input, with the
  // starter's frames next there. +SBK_FILL_ROUNDS sets how many rounds must
  // show this.
  task automatic test_hang_random();
    sbk_job          jobs[$];
    sbk_job          victim;
    sbk_job          starter;
    sbk_job          job;
    sbk_tag_t        tag;
    string           kind;
    int              rounds;
    int              victim_ctx;
    int              starter_ctx;
    int              second_ctx;
    int              offset;
    int              hangs[$];
    int              extra;
    int              ctx;
    longint unsigned first;
    longint unsigned kill_at;
    longint unsigned killed;
    longint unsigned setup;
    longint unsigned unused;
    longint unsigned whole;
    longint unsigned commit;
    longint unsigned frame_start;
    longint unsigned frame_last;
    int              units;
    int              fills;
    int              fill_rounds;
    bit              filled;
    bit              hung;

    if (!offload) $fatal(1, "hang_random runs in the offload build");
    if (!$value$plusargs("SBK_ROUNDS=%d", rounds)) rounds = 12;
    if (!$value$plusargs("SBK_FILL_ROUNDS=%d", fill_rounds)) fill_rounds = 0;
    fills = 0;
    env.software_setup(4);
    load_l5();

    for (int round = 0; round < rounds; round++) begin
      jobs.delete();

      // contexts, latency and the kill
      for (int c = 0; c < CTX; c++) set_setup(c, $urandom_range(15, 1), $urandom_range(3, 0) == 0);
      env.axi.min_latency = 1;
      env.axi.max_latency = $urandom_range(600, 16);
      victim_ctx  = $urandom_range(CTX - 1, 0);
      starter_ctx = (victim_ctx + $urandom_range(CTX - 1, 1)) % CTX;
      second_ctx  = -1;
      case ($urandom_range(2, 0))
        0:       kind = "abort";
        1:       kind = "timeout";
        default: kind = "axi_error";
      endcase
      if (kind == "abort" && $urandom_range(1, 0)) begin
        do second_ctx = $urandom_range(CTX - 1, 0); while (second_ctx == victim_ctx || second_ctx == starter_ctx);
      end

      // victim, jobs queued behind it and on other contexts
      victim = short_job($sformatf("hang_%0d_victim", round), victim_ctx, kind == "axi_error" ? 2 : $urandom_range(2, 1),
                         $urandom_range(2, 1), $urandom_range(1, 0));
      jobs.push_back(victim);
      extra = $urandom_range(2, 0);
      for (int e = 0; e < extra; e++) begin
        do ctx = $urandom_range(CTX - 1, 0); while (ctx == starter_ctx);
        jobs.push_back(short_job($sformatf("hang_%0d_extra_%0d", round, e), ctx, $urandom_range(2, 1),
                                 $urandom_range(2, 1), $urandom_range(1, 0)));
      end
      starter = short_job($sformatf("hang_%0d_starter", round), starter_ctx, $urandom_range(2, 1),
                          $urandom_range(2, 1), $urandom_range(1, 0));

      foreach (jobs[j]) begin
        if (kind == "abort" && jobs[j].ctx inside {victim_ctx, second_ctx}) jobs[j].abort_or_flush = 1'b1;
        if (kind == "timeout" && jobs[j].ctx == victim_ctx) jobs[j].timeout_or_ok = 1'b1;
      end
      if (kind == "timeout") begin
        units = $urandom_range(3, 1);
        set_timeout(victim_ctx, units);
      end
      if (kind == "axi_error") begin
        victim.expect_axi_error = 1'b1;
        victim.fail_bin         = 1;
        tag     = '0;
        tag.ctx = 2'(victim_ctx);
        tag.job = 8'(env.next_job[victim_ctx]);
        tag.bin = 8'd1;
        env.axi.arm_error(tag);
      end
      foreach (jobs[j]) env.submit_job(jobs[j]);
      env.write_descriptor(starter_ctx, starter.cfg);
      jobs.push_back(starter);
      wait_first_slot(victim_ctx, victim.number, 400000, first);
      fork
        watch_first_read(starter.cfg.base, starter.cfg.base + 40'(starter.cfg.length), 64'(HANG_LIMIT));
      join_none

      // the starter's SUBMIT against the kill
      offset = $urandom_range(200, 0) - 100;
      if (kind == "abort") begin
        wait_signal_frame(victim, first + longint'($urandom_range(2500, 0)), kill_at);
        kill_at += longint'($urandom_range(400, 0));
        if (offset < 0) begin
          wait_until(kill_at + longint'(offset));
          submit_staged(starter, setup);
        end
        wait_until(kill_at);
        abort_staged(victim_ctx, unused);
        if (second_ctx >= 0) abort_staged(second_ctx, unused);
        if (offset >= 0) begin
          wait_until(kill_at + longint'(offset));
          submit_staged(starter, setup);
        end
      end else begin
        killed = 0;
        while (killed == 0 && last_bin_commit(victim) == 0 && sbk_hub::core_cycle - first < 64'(HANG_LIMIT)) begin
          @(posedge env.sys.core_clk);
          killed = job_kill_cycle(victim_ctx, victim.number, first);
        end
        wait_until(sbk_hub::core_cycle + longint'(offset + 100));
        submit_staged(starter, setup);
      end
      wait_jobs_or_hang(jobs, HANG_LIMIT, hung);

      // outcome of the round
      killed = job_kill_cycle(victim_ctx, victim.number, first);
      $display("[%0t] hang_random: round %0d, %s of ctx %0d at %0d%s, latency up to %0d, ctx %0d SUBMIT %0d and first read %0d cycles from it%s",
               $time, round, kind, victim_ctx, killed, second_ctx >= 0 ? $sformatf(" and of ctx %0d", second_ctx) : "",
               env.axi.max_latency, starter_ctx, longint'(setup) - longint'(killed),
               longint'(first_read) - longint'(killed), hung ? ", no record" : "");
      filled = read_during_fill(starter, killed, frame_start, frame_last);
      fills += filled;
      $display("[%0t] hang_random: round %0d, frame at the FFT input from %0d to %0d, starter read %s",
               $time, round, frame_start, frame_last, filled ? "during its fill" : "outside a fill");

      // a timeout may miss a job whose last bin commits in time
      whole = job_kill_cycle(victim_ctx, victim.number, first, 1'b1);
      if ((kind == "abort" && whole == 0) || (kind == "axi_error" && killed == 0))
        `SBK_ERROR(("hang_random: round %0d, the victim's job was not killed", round));
      if (kind == "timeout" && whole == 0 && !hung) begin
        commit = last_bin_commit(victim);
        if (victim.got[0][19:16] != STATUS_OK || commit == 0 || commit > first + 64'(TIMEOUT_TICK * (units + 1)))
          `SBK_ERROR(("hang_random: round %0d, no timeout of the victim, its last bin committed %0d cycles after its first slot",
                      round, longint'(commit) - longint'(first)));
      end

      if (hung) begin
        hangs.push_back(round);
        show_timeline(killed - 200, killed + 3000);
      end else begin
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("hang_random: round %0d, record of %s differs from the model", round, jobs[j].name));
        if (starter.got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("hang_random: round %0d, the starting job ended with status %0d", round,
                      starter.got[0][19:16]));
      end
      if (kind == "axi_error" && !env.axi.injected)
        `SBK_ERROR(("hang_random: round %0d, no burst of the victim's bin 1 was read", round));
      if (kind == "timeout") set_timeout(victim_ctx, 0);
      checks++;
    end

    $display("[%0t] hang_random: %0d rounds, starter read during a fill in %0d", $time, rounds, fills);
    if (fills < fill_rounds)
      `SBK_ERROR(("hang_random: starter read during a fill in %0d rounds, at least %0d expected", fills, fill_rounds));
    foreach (hangs[h]) `SBK_ERROR(("hang_random: no record in round %0d", hangs[h]));
  endtask

  // ===========================================================================
  // Two aborts inside a full-rate forward frame
  // ===========================================================================

  // Context 0's one-bin pilot job reads its snapshot at a short fixed
  // latency, so the forward frame of its noise pass is fed at full rate.
  // Context 1's one-bin pilot job is written once the victim's first read
  // burst is seen, so its SUBMIT follows that burst by its 16 descriptor
  // writes. Both contexts are aborted in consecutive APB transfers while that
  // frame is fed, and a one-bin pilot job of context 2 is submitted 70 cycles
  // after the second ABORT. Each round replays the three jobs with the
  // aborts one step later. Every record is compared with the model, and a
  // job with no record within the limit is a hang.
  //
  // The aborts give three kill pulses, and the multiplier takes no FFT output
  // beat in a kill cycle. The FFT input therefore stalls while the killed
  // frame is filled with zeros, and the fill ends a cycle after the wipe's
  // own killed frame, with context 2's first forward frame already waiting.
  task automatic test_abort_pair_full_rate();
    sbk_job          victim;
    sbk_job          second;
    sbk_job          starter;
    sbk_job          jobs[$];
    int              first_delay;
    int              last_delay;
    int              step;
    int              gap;
    int              latency;
    int              hangs[$];
    bit [39:0]       low;
    bit [39:0]       high;
    longint unsigned victim_read;
    longint unsigned setup[2];
    longint unsigned submitted;
    bit              hung;

    if (!offload) $fatal(1, "abort_pair_full_rate runs in the offload build");
    if (!$value$plusargs("SBK_KILL_FIRST=%d", first_delay)) first_delay = 1100;
    if (!$value$plusargs("SBK_KILL_LAST=%d", last_delay)) last_delay = 1900;
    if (!$value$plusargs("SBK_KILL_STEP=%d", step)) step = 100;
    if (!$value$plusargs("SBK_SUBMIT_GAP=%d", gap)) gap = 70;
    fixed_axi_timing();
    if (!$value$plusargs("SBK_READ_LATENCY=%d", latency)) begin
      env.axi.min_latency = 20;
      env.axi.max_latency = 20;
    end
    flat_contexts();

    victim  = short_job("pair_rate_victim", 0, 1, 1, 1'b1);
    second  = short_job("pair_rate_second", 1, 1, 1, 1'b1);
    starter = short_job("pair_rate_starter", 2, 1, 1, 1'b1);
    low     = {victim.cfg.base[39:8], 8'h00};
    high    = victim.cfg.base + 40'(victim.cfg.length);

    for (int delay = first_delay; delay <= last_delay; delay += step) begin
      jobs.delete();
      jobs.push_back(replay_job($sformatf("pair_rate_%0d_victim", delay), victim));
      jobs.push_back(replay_job($sformatf("pair_rate_%0d_second", delay), second));
      jobs.push_back(replay_job($sformatf("pair_rate_%0d_starter", delay), starter));
      jobs[0].end_status     = STATUS_ABORTED;
      jobs[1].end_status     = STATUS_ABORTED;

      // victim, then the second job at its first read burst
      fork
        watch_first_read(low, high, 64'(HANG_LIMIT));
      join_none
      env.write_descriptor(2, jobs[2].cfg);
      env.submit_job(jobs[0]);
      while (first_read == 0) @(posedge env.sys.core_clk);
      victim_read = first_read;
      env.submit_job(jobs[1]);

      // two aborts, then the starter
      wait_until(victim_read + longint'(delay));
      abort_staged(0, setup[0]);
      abort_staged(1, setup[1]);
      wait_until(setup[1] + longint'(gap));
      submit_staged(jobs[2], submitted);
      wait_jobs_or_hang(jobs, HANG_LIMIT, hung);

      $display("[%0t] abort_pair_full_rate: ABORT setups %0d and %0d cycles after the victim's first read, starter SUBMIT %0d after the second%s",
               $time, longint'(setup[0]) - longint'(victim_read), longint'(setup[1]) - longint'(victim_read),
               longint'(submitted) - longint'(setup[1]), hung ? ", no record" : "");
      if (hung) begin
        hangs.push_back(delay);
        show_timeline(setup[0] - 200, setup[0] + 3000);
      end else begin
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("abort_pair_full_rate: delay %0d, record of %s differs from the model", delay, jobs[j].name));
        if (jobs[2].got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("abort_pair_full_rate: delay %0d, the starting job ended with status %0d", delay,
                      jobs[2].got[0][19:16]));
      end
      checks++;
    end

    foreach (hangs[h])
      `SBK_ERROR(("abort_pair_full_rate: no record with the ABORTs %0d cycles after the victim's first read", hangs[h]));
  endtask

  // ===========================================================================
  // Abort right after a submission
  // ===========================================================================

  // Context 0's two-bin pilot job is aborted 0 to 29 cycles after its
  // SUBMIT, and context 1's staged one-bin job is submitted in the next APB
  // transfer. The gap runs from the SUBMIT's PREADY cycle to the ABORT's
  // setup cycle, so gap 0 puts the ABORT in the transfer right after the
  // SUBMIT. Both descriptors are staged and the status reads come last, so
  // the three writes have no idle cycle between them. Each round places the
  // ABORT one cycle later, and a measured gap other than the planned one
  // fails the round.
  //
  // A job begins within 20 cycles of its acceptance, and before that the
  // abort finds it queued. Up to a gap of 19 the victim may therefore end
  // ABORTED or FLUSHED, and from 20 on it must end ABORTED.
  task automatic test_abort_after_submit();
    sbk_job          victim;
    sbk_job          starter;
    sbk_job          jobs[$];
    int              first_gap;
    int              last_gap;
    int              measured;
    int              hangs[$];
    int              flushed;
    longint unsigned submitted;
    longint unsigned accepted;
    longint unsigned aborted;
    longint unsigned setup;
    sbk_status_e     ended;
    bit              hung;

    if (!offload) $fatal(1, "abort_after_submit runs in the offload build");
    if (!$value$plusargs("SBK_GAP_FIRST=%d", first_gap)) first_gap = 0;
    if (!$value$plusargs("SBK_GAP_LAST=%d", last_gap)) last_gap = 29;
    fixed_axi_timing();
    flat_contexts();
    victim  = short_job("early_victim", 0, 2, 1, 1'b1);
    starter = short_job("early_job", 1, 1, 1, 1'b1);

    flushed = 0;
    for (int gap = first_gap; gap <= last_gap; gap++) begin
      jobs.delete();
      jobs.push_back(replay_job($sformatf("early_%0d_victim", gap), victim));
      jobs.push_back(replay_job($sformatf("early_%0d_job", gap), starter));
      if (gap < 20) jobs[0].abort_or_flush = 1'b1;
      else          jobs[0].end_status     = STATUS_ABORTED;

      // staged descriptors
      env.write_descriptor(0, jobs[0].cfg);
      env.write_descriptor(1, jobs[1].cfg);

      // SUBMIT, ABORT and SUBMIT, then the status reads
      send_submit(jobs[0], submitted);
      accepted = env.apb.ready_cycle;
      wait_until(accepted + longint'(gap));
      abort_staged(0, aborted);
      send_submit(jobs[1], setup);
      check_accepted(jobs[0]);
      check_accepted(jobs[1]);
      measured = int'(longint'(aborted) - longint'(accepted));
      if (measured != gap)
        `SBK_ERROR(("abort_after_submit: ABORT %0d cycles after the SUBMIT's PREADY, planned %0d", measured, gap));

      wait_jobs_or_hang(jobs, HANG_LIMIT, hung);
      ended = sbk_status_e'(jobs[0].got[0][19:16]);
      $display("[%0t] abort_after_submit: gap %0d, ABORT setup %0d cycles after the SUBMIT's PREADY at %0d, %s",
               $time, gap, measured, accepted, hung ? "no record" : $sformatf("victim %s", ended.name()));
      if (hung) begin
        hangs.push_back(gap);
        show_timeline(submitted - 200, submitted + 3000);
      end else begin
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("abort_after_submit: gap %0d, record of %s differs from the model", gap, jobs[j].name));
        if (!(ended inside {STATUS_ABORTED, STATUS_FLUSHED}) || (gap >= 20 && ended != STATUS_ABORTED))
          `SBK_ERROR(("abort_after_submit: gap %0d, the victim ended %s", gap, ended.name()));
        if (jobs[1].got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("abort_after_submit: gap %0d, the other job ended with status %0d", gap,
                      jobs[1].got[0][19:16]));
        flushed += (ended == STATUS_FLUSHED);
      end
      checks++;
    end

    $display("[%0t] abort_after_submit: gaps %0d to %0d, victim flushed in %0d rounds", $time, first_gap, last_gap,
             flushed);
    foreach (hangs[h])
      `SBK_ERROR(("abort_after_submit: no record with the ABORT %0d cycles after the victim's SUBMIT", hangs[h]));
  endtask
