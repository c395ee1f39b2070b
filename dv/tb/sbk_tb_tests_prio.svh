// =============================================================================
// sbk_tb_tests_prio.svh : several priority contexts and held boundaries
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Slots of one context between two cycles that were not killed and run again
  function int kept_slots_of(int ctx, longint unsigned from_cycle, longint unsigned to_cycle);
    int count;
    count = 0;
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].cycle > from_cycle && sbk_hub::slots[i].cycle < to_cycle
          && sbk_hub::slots[i].tag.ctx == 2'(ctx) && !slot_run_again(i))
        count++;
    return count;
  endfunction

  // Waits until a job has taken the slot of its last bin
  task automatic wait_last_bin(sbk_job job, longint unsigned limit);
    longint unsigned began;
    int              last;
    began = sbk_hub::core_cycle;
    forever begin
      last = last_slot_index(job.ctx, job.number);
      if (last >= 0 && !sbk_hub::slots[last].tag.noise
          && int'(sbk_hub::slots[last].tag.bin) == int'(job.cfg.bin_count) - 1)
        break;
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > limit)
        $fatal(1, "%s: ctx %0d job %0d never took its last bin", name, job.ctx, job.number);
    end
  endtask

  // Cycle of a job's last commit on job_bus
  function longint unsigned last_commit_cycle(sbk_job job);
    longint unsigned cycle;
    cycle = 0;
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(job.ctx) && sbk_hub::bin_events[i].tag.job == 8'(job.number)
          && sbk_hub::bin_events[i].commit && sbk_hub::bin_events[i].cycle > cycle)
        cycle = sbk_hub::bin_events[i].cycle;
    return cycle;
  endfunction

  task automatic wait_matched(sbk_job jobs[$], longint unsigned limit, string what);
    longint unsigned began;
    bit              all;
    began = sbk_hub::core_cycle;
    do begin
      @(posedge env.sys.core_clk);
      all = 1'b1;
      foreach (jobs[j]) all &= jobs[j].matched;
      if (sbk_hub::core_cycle - began > limit) $fatal(1, "%s: the records of %s never matched", name, what);
    end while (!all);
  endtask

  // ===========================================================================
  // Three priority contexts within one slot
  // ===========================================================================

  // Three priority contexts submit a two-bin job each within one slot, while
  // the fourth context is backlogged. The first priority job to start must
  // take its noise pass within one slot of the first submission, and every
  // later one at the slot boundary that follows the start before it, or its
  // own submission when that is later. A slot taken between the two must
  // have been killed and run again, and at most one may be taken. One slot
  // in cycles is the gap between two bins of one job of the same
  // configuration. Jobs that wait for their first slot together start in
  // the order of their submissions. The first submission falls in a bin of
  // the backlogged context, right after the sequencer takes its next bin
  // speculatively.
  // The priority contexts then take slots in turn, and no slot of the
  // backlogged context is kept until the last priority bin is taken.
  task automatic test_priority_three();
    localparam int ROUNDS       = 4;
    localparam int BINS         = 2;
    localparam int BEGIN_SPREAD = 20;
    int              normal;
    int              urgent[3];
    int              order[3];
    int              held;
    int              previous;
    int              last_index;
    int              first_done;
    int              late;
    int              between;
    int              kept;
    int              spacing[2];
    sbk_job          first_normal;
    sbk_job          jobs[3];
    sbk_job          round_jobs[$];
    longint unsigned slot_time;
    longint unsigned setup[3];
    longint unsigned started[3];
    longint unsigned origin;
    longint unsigned finished;
    int              seen;

    if (!offload) $fatal(1, "priority_three runs in the offload build");
    load_l5();
    normal = $urandom_range(CTX - 1, 0);
    held   = 0;
    for (int c = 0; c < CTX; c++) begin
      if (c == normal) continue;
      urgent[held] = c;
      held++;
    end
    urgent.shuffle();
    set_setup(normal, $urandom_range(4, 2), 1'b0);
    foreach (urgent[u]) set_setup(urgent[u], 1, 1'b1);

    // the normal context stays backlogged
    refill_bins  = 4;
    refill_k     = 2;
    refill_pilot = 1'b1;
    first_normal = short_job($sformatf("priority_three_c%0d_0", normal), normal, refill_bins, refill_k, refill_pilot);
    submit_counted(first_normal);
    submit_counted(short_job($sformatf("priority_three_c%0d_1", normal), normal, refill_bins, refill_k, refill_pilot));
    refill[normal] = 1'b1;
    start_reader();

    // one slot of the same configuration
    wait_last_bin(first_normal, 2000000);
    slot_time = first_slot_cycle_of_bin(normal, first_normal.number, 1)
              - first_slot_cycle_of_bin(normal, first_normal.number, 0);
    $display("[%0t] priority_three: ctx %0d backlogged, priority ctx %0d %0d %0d submitting in that order, one slot %0d cycles",
             $time, normal, urgent[0], urgent[1], urgent[2], slot_time);

    late = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      foreach (jobs[u]) begin
        jobs[u] = short_job($sformatf("priority_three_urgent_%0d_%0d", r, u), urgent[u], BINS, 2, 1'b1);
        env.write_descriptor(urgent[u], jobs[u].cfg);
      end

      // a speculative bin of the normal context, and in odd rounds up to
      // half a slot more
      seen = sbk_hub::slots.size();
      while (!(sbk_hub::slots.size() > seen && speculative_now() && sbk_hub::slots[$].tag.ctx == 2'(normal)))
        @(posedge env.sys.core_clk);
      if (r % 2 == 1) sched_cycles($urandom_range(int'(slot_time) / 2, 1));

      // back to back in round 0, spread over one slot otherwise
      spacing[0] = (r == 0) ? 0 : $urandom_range(int'(slot_time) / 2 - 40, 0);
      spacing[1] = (r == 0) ? 0 : $urandom_range(int'(slot_time) / 2 - 40, 0);
      foreach (jobs[u]) begin
        if (u > 0) sched_cycles(spacing[u-1]);
        submit_staged(jobs[u], setup[u]);
      end
      foreach (jobs[u]) wait_first_slot(urgent[u], jobs[u].number, 2000000, started[u]);
      foreach (jobs[u]) wait_last_bin(jobs[u], 2000000);

      // start order
      order = '{0, 1, 2};
      order.sort() with (started[item]);
      $display("[%0t] priority_three: round %0d, submissions at +0 +%0d +%0d, starts in the order ctx %0d %0d %0d",
               $time, r, setup[1] - setup[0], setup[2] - setup[0], urgent[order[0]], urgent[order[1]],
               urgent[order[2]]);
      foreach (order[k]) begin
        int u;
        u = order[k];
        origin = (k == 0) ? setup[0] : (started[order[k-1]] > setup[u]) ? started[order[k-1]] : setup[u];
        between   = 0;
        kept      = 0;
        foreach (sbk_hub::slots[i])
          if (sbk_hub::slots[i].cycle > origin && sbk_hub::slots[i].cycle < started[u]) begin
            between++;
            kept += !slot_run_again(i);
          end
        $display("[%0t] priority_three: round %0d, ctx %0d job %0d first slot %0d cycles after its submission and %0d after %s, %0d slots between, %0d kept, one slot %0d",
                 $time, r, urgent[u], jobs[u].number, started[u] - setup[u], started[u] - origin,
                 (k == 0) ? "the first submission" : "the previous start or its own submission", between, kept,
                 slot_time);
        if (!sbk_hub::slots[first_slot_index(urgent[u], jobs[u].number)].tag.noise)
          `SBK_ERROR(("priority_three: ctx %0d job %0d began with a bin, not its noise pass", urgent[u],
                      jobs[u].number));
        if (between > 1 || kept != 0 || (k == 0 && started[u] - origin > slot_time)) begin
          `SBK_ERROR(("priority_three: round %0d, ctx %0d job %0d started %0d cycles after %s with %0d slots between, %0d of them kept, one slot is %0d",
                      r, urgent[u], jobs[u].number, started[u] - origin,
                      (k == 0) ? "the first submission" : "the previous start or its own submission", between, kept,
                      slot_time));
          show_slots(origin, started[u]);
          late++;
        end
      end

      // Jobs waiting for their first slot go in the order in which they
      // began, which follows the submissions when they are accepted more
      // than BEGIN_SPREAD cycles apart
      foreach (jobs[a])
        foreach (jobs[b])
          if (setup[b] > setup[a] + BEGIN_SPREAD && setup[b] < started[order[0]] && started[b] < started[a]) begin
            `SBK_ERROR(("priority_three: round %0d, ctx %0d submitted %0d cycles before ctx %0d and both waited for a slot, but it started %0d cycles later",
                        r, urgent[a], setup[b] - setup[a], urgent[b], started[a] - started[b]));
            late++;
          end

      // priority contexts in turn until the first of them takes its last bin
      first_done = sbk_hub::slots.size();
      foreach (jobs[u])
        if (last_slot_index(urgent[u], jobs[u].number) < first_done)
          first_done = last_slot_index(urgent[u], jobs[u].number);
      previous = -1;
      for (int i = first_slot_index(urgent[order[0]], jobs[order[0]].number); i <= first_done; i++) begin
        if (sbk_hub::slots[i].tag.ctx == 2'(normal)) continue;
        if (previous >= 0 && sbk_hub::slots[i].tag.ctx == sbk_hub::slots[previous].tag.ctx
            && sbk_hub::slots[i].cycle > started[order[2]]) begin
          `SBK_ERROR(("priority_three: round %0d, ctx %0d took two priority slots in a row at cycle %0d while the others had bins left",
                      r, sbk_hub::slots[i].tag.ctx, sbk_hub::slots[i].cycle));
          show_slots(sbk_hub::slots[previous].cycle, sbk_hub::slots[i].cycle);
        end
        previous = i;
      end

      // no kept slot of the normal context while priority work was left
      last_index = 0;
      foreach (jobs[u])
        if (last_slot_index(urgent[u], jobs[u].number) > last_index) last_index = last_slot_index(urgent[u], jobs[u].number);
      finished = sbk_hub::slots[last_index].cycle;
      if (kept_slots_of(normal, setup[0], finished) != 0) begin
        `SBK_ERROR(("priority_three: round %0d, %0d slots of ctx %0d kept between the first priority submission and the last priority bin",
                    r, kept_slots_of(normal, setup[0], finished), normal));
        show_slots(setup[0], finished);
      end

      // every priority record before the next round
      round_jobs.delete();
      foreach (jobs[u]) round_jobs.push_back(jobs[u]);
      wait_matched(round_jobs, 2000000, "the priority jobs");
      checks++;
    end
    $display("[%0t] priority_three: %0d late or out-of-order priority starts in %0d", $time, late, 3 * ROUNDS);
    stop_reader();
    if (matched_records(normal) == 0)
      `SBK_ERROR(("priority_three: ctx %0d has no record equal to the model", normal));
  endtask

  // ===========================================================================
  // Held boundary that ends with no slot for the priority job
  // ===========================================================================

  // The priority context has a one-entry ring that software reads only
  // between rounds, and submits two jobs. Ring room counts the first job's
  // record only once its ring write starts, so the second job holds the
  // slot boundary while the first one's last bin commits, and then finds the
  // ring full. The FFT idles in that hold. The test prints the idle FFT
  // cycles from the first job's last slot to the first FFT beat of the next
  // slot of another context.
  // No other context may keep a slot before the last bin has committed, the
  // priority context gets no slot once the record has been taken for its
  // ring write, and the backlogged context goes on.
  task automatic test_priority_hold_idle();
    localparam int ROUNDS = 3;
    int              urgent;
    int              other;
    int              last;
    int              next;
    int              other_slots;
    int              own_slots;
    sbk_job          filler;
    sbk_job          waiting;
    sbk_job          round_jobs[$];
    longint unsigned taken;
    longint unsigned committed;
    longint unsigned last_cycle;
    longint unsigned began;
    longint unsigned span_idle;
    longint unsigned span_empty;
    longint unsigned idle_total;
    longint unsigned slot_time;
    longint          next_beat;

    if (!offload) $fatal(1, "priority_hold_idle runs in the offload build");
    load_l5();
    urgent = $urandom_range(CTX - 1, 0);
    other  = (urgent + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    set_setup(urgent, 1, 1'b1);
    set_setup(other, 2, 1'b0);
    env.rings.setup(urgent, env.rings.base[urgent], 0);

    refill_bins  = 4;
    refill_k     = 2;
    refill_pilot = 1'b1;
    for (int n = 0; n < 2; n++)
      submit_counted(short_job($sformatf("priority_hold_idle_c%0d_%0d", other, n), other, refill_bins, refill_k,
                               refill_pilot));
    refill[other] = 1'b1;
    start_reader();

    idle_total = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      env.rings.reading[urgent] = 1'b0;
      filler  = short_job($sformatf("priority_hold_idle_filler_%0d", r), urgent, 2, 2, 1'b1);
      waiting = short_job($sformatf("priority_hold_idle_waiting_%0d", r), urgent, 2, 2, 1'b1);
      end_watching = 1'b1;
      fork
        watch_record_port(urgent);
      join_none
      env.submit_job(filler);
      env.submit_job(waiting);

      // the filler's record is taken and fills the ring
      wait_last_bin(filler, 2000000);
      last       = last_slot_index(urgent, filler.number);
      last_cycle = sbk_hub::slots[last].cycle;
      slot_time  = last_cycle - first_slot_cycle_of_bin(urgent, filler.number, 0);
      began      = sbk_hub::core_cycle;
      while (end_taken_cycle == 0) begin
        @(posedge env.sys.core_clk);
        if (sbk_hub::core_cycle - began > 1000000) $fatal(1, "priority_hold_idle: the filler's end was never taken");
      end
      taken        = end_taken_cycle;
      end_watching = 1'b0;

      // the backlogged context takes slots while the ring is full
      began = sbk_hub::core_cycle;
      while (slots_between(other, taken, sbk_hub::core_cycle, 1'b0) < 2) begin
        @(posedge env.sys.core_clk);
        if (sbk_hub::core_cycle - began > 1000000)
          $fatal(1, "priority_hold_idle: ctx %0d got no slot while the ring of ctx %0d was full", other, urgent);
      end
      sched_cycles(int'(slot_time));

      // idle FFT from the filler's last slot to the first beat of the next
      // slot of another context, the waiting job's slots in between counted busy
      next = last + 1;
      while (next < sbk_hub::slots.size() && sbk_hub::slots[next].tag.ctx == 2'(urgent)) next++;
      if (next >= sbk_hub::slots.size()) $fatal(1, "priority_hold_idle: no slot of another context after the filler's last bin");
      next_beat = fft_first_frame(sbk_hub::slots[next].tag, sbk_hub::slots[next].cycle);
      if (next_beat < 0) $fatal(1, "priority_hold_idle: the slot after the filler's last bin sent no frame");
      span_idle  = longint'(next_beat) - last_cycle - run_cycles(sbk_hub::fft_busy, last_cycle, longint'(next_beat));
      span_empty = run_cycles(sbk_hub::slot_empty, last_cycle, sbk_hub::slots[next].cycle);
      idle_total += span_idle;
      $display("[%0t] priority_hold_idle: round %0d, filler job %0d last bin taken at %0d, committed %0d and its record taken %0d cycles later, next slot of another context ctx %0d job %0d %s %0d after %0d cycles, %0d slots of ctx %0d between, idle FFT %0d cycles, sequencer empty %0d, one slot %0d",
               $time, r, filler.number, last_cycle, last_commit_cycle(filler) - last_cycle, taken - last_cycle,
               sbk_hub::slots[next].tag.ctx,
               sbk_hub::slots[next].tag.job, sbk_hub::slots[next].tag.noise ? "noise" : "bin",
               sbk_hub::slots[next].tag.bin, sbk_hub::slots[next].cycle - last_cycle, next - last - 1, urgent,
               span_idle, span_empty,
               slot_time);

      // held boundary while the last bin commits, then a full ring
      committed = last_commit_cycle(filler);
      other_slots = 0;
      for (int c = 0; c < CTX; c++)
        if (c != urgent) other_slots += kept_slots_of(c, last_cycle, committed + 1);
      if (other_slots != 0) begin
        `SBK_ERROR(("priority_hold_idle: round %0d, %0d slots of other contexts kept while ctx %0d held the boundary behind its last commit",
                    r, other_slots, urgent));
        show_slots(last_cycle, committed);
      end
      own_slots = slots_between(urgent, taken + 2, sbk_hub::core_cycle, 1'b0);
      if (own_slots != 0) begin
        `SBK_ERROR(("priority_hold_idle: round %0d, ctx %0d took %0d slots with its ring full", r, urgent,
                    own_slots));
        show_slots(taken, sbk_hub::core_cycle);
      end
      if (waiting.matched) `SBK_ERROR(("priority_hold_idle: round %0d, job %0d ended with its ring full", r,
                                       waiting.number));

      // reading the ring lets the waiting job finish
      env.rings.reading[urgent] = 1'b1;
      round_jobs.delete();
      round_jobs.push_back(filler);
      round_jobs.push_back(waiting);
      wait_matched(round_jobs, 2000000, "the priority jobs");
      checks++;
    end
    $display("[%0t] priority_hold_idle: %0d idle FFT cycles over %0d held boundaries that ended with a full ring, %0.1f each",
             $time, idle_total, ROUNDS, real'(idle_total) / ROUNDS);
    stop_reader();
    if (matched_records(other) == 0)
      `SBK_ERROR(("priority_hold_idle: ctx %0d has no record equal to the model", other));
  endtask

  // ===========================================================================
  // Next job of a priority context begun during its last bins
  // ===========================================================================

  // The priority context submits its next job as the sequencer takes the
  // last bin of its running job, beside a backlogged context. Each round
  // then meets that overlap with one event: an abort at the submission, an
  // abort at the new job's first slot, a timeout due after the last bin was
  // taken, and a RING_TAIL write that leaves no entry for the old job's
  // record until it is restored. Records are compared with the model, a job
  // whose last bin committed before the abort or before its timeout was due
  // must end OK, a job that had a slot before the abort must end ABORTED,
  // and the full ring gives the context no slot and writes no record.
  localparam int OVERLAP_ABORT_SUBMIT = 0;
  localparam int OVERLAP_ABORT_START  = 1;
  localparam int OVERLAP_TIMEOUT      = 2;
  localparam int OVERLAP_RING_FULL    = 3;

  // Cycle of the commit of a job's last bin, 0 when it never committed
  function longint unsigned last_bin_commit(sbk_job job);
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(job.ctx) && sbk_hub::bin_events[i].tag.job == 8'(job.number)
          && !sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].commit
          && int'(sbk_hub::bin_events[i].tag.bin) == int'(job.cfg.bin_count) - 1)
        return sbk_hub::bin_events[i].cycle;
    return 0;
  endfunction

  // Abort written with no idle cycle, returning its setup cycle
  task automatic abort_staged(int ctx, output longint unsigned setup);
    bit [31:0] unused;
    bit        error;
    env.apb.transfer(1'b1, ctx_reg(ctx, CTX_ABORT), 32'($urandom), unused, error, 1'b1);
    setup = env.apb.setup_cycle;
    if (error) `SBK_ERROR(("%s: ABORT of ctx %0d completed with PSLVERR", name, ctx));
  endtask

  // Status against the abort: OK when the last bin committed before it,
  // ABORTED when the job had a slot before it, and never FLUSHED once run
  function void check_abort_status(string what, sbk_job job, longint unsigned abort_setup);
    longint unsigned committed;
    longint unsigned first;
    int              status;
    status    = int'(job.got[0][19:16]);
    committed = last_bin_commit(job);
    first     = first_slot_cycle(job.ctx, job.number);
    $display("[%0t] priority_overlap: %s job %0d status %0d, first slot %0d, last bin committed %0d, abort at %0d",
             $time, what, job.number, status, first, committed, abort_setup);
    if (committed != 0 && committed <= abort_setup && status != int'(STATUS_OK))
      `SBK_ERROR(("priority_overlap: %s job %0d committed its last bin before the abort and ended with status %0d",
                  what, job.number, status));
    if (first != 0 && first <= abort_setup && status == int'(STATUS_FLUSHED))
      `SBK_ERROR(("priority_overlap: %s job %0d had a slot before the abort and ended FLUSHED", what, job.number));
    if (first != 0 && first <= abort_setup && (committed == 0 || committed > abort_setup)
        && !(status inside {int'(STATUS_OK), int'(STATUS_ABORTED)}))
      `SBK_ERROR(("priority_overlap: %s job %0d ran at the abort and ended with status %0d", what, job.number,
                  status));
  endfunction

  // Status against the timeout: OK when the last bin committed before the
  // timeout was due, TIMEOUT or OK otherwise
  function void check_timeout_status(string what, sbk_job job, int units);
    longint unsigned committed;
    longint unsigned first;
    int              status;
    status    = int'(job.got[0][19:16]);
    committed = last_bin_commit(job);
    first     = first_slot_cycle(job.ctx, job.number);
    if (committed == 0)
      $display("[%0t] priority_overlap: %s job %0d status %0d, last bin not committed, timeout due %0d to %0d cycles after its first slot",
               $time, what, job.number, status, 1024 * units, 1024 * (units + 1));
    else
      $display("[%0t] priority_overlap: %s job %0d status %0d, last bin committed %0d cycles after its first slot, timeout due %0d to %0d cycles after it",
               $time, what, job.number, status, committed - first, 1024 * units, 1024 * (units + 1));
    if (committed != 0 && committed - first <= 1024 * units && status != int'(STATUS_OK))
      `SBK_ERROR(("priority_overlap: %s job %0d committed its last bin %0d cycles after its first slot, before its timeout, and ended with status %0d",
                  what, job.number, committed - first, status));
    if (!(status inside {int'(STATUS_OK), int'(STATUS_TIMEOUT)}))
      `SBK_ERROR(("priority_overlap: %s job %0d ended with status %0d under a timeout", what, job.number, status));
  endfunction

  task automatic test_priority_overlap();
    localparam int ROUNDS = 4;
    int              urgent;
    int              other;
    int              units;
    int              own_slots;
    sbk_job          running;
    sbk_job          queued;
    sbk_job          after;
    sbk_job          round_jobs[$];
    longint unsigned setup;
    longint unsigned abort_setup;
    longint unsigned started;
    longint unsigned taken_span;
    longint unsigned full_from;
    longint unsigned first;
    bit [15:0]       head;
    bit [15:0]       true_tail;
    bit [31:0]       unused;
    bit              error;

    if (!offload) $fatal(1, "priority_overlap runs in the offload build");
    load_l5();
    urgent = $urandom_range(CTX - 1, 0);
    other  = (urgent + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    set_setup(urgent, 1, 1'b1);
    set_setup(other, 2, 1'b0);

    refill_bins  = 4;
    refill_k     = 2;
    refill_pilot = 1'b1;
    for (int n = 0; n < 2; n++)
      submit_counted(short_job($sformatf("priority_overlap_c%0d_%0d", other, n), other, refill_bins, refill_k,
                               refill_pilot));
    refill[other] = 1'b1;
    start_reader();

    taken_span = 0;
    units      = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      running = short_job($sformatf("priority_overlap_running_%0d", r), urgent, 2, 2, 1'b1);
      queued  = short_job($sformatf("priority_overlap_next_%0d", r), urgent, 2, 2, 1'b1);

      // the timeout is due one tick after the last bin was taken in earlier rounds
      if (r == OVERLAP_TIMEOUT) begin
        units = int'((taken_span + 1023) / 1024);
        set_timeout(urgent, units);
        running.timeout_or_ok = 1'b1;
        queued.timeout_or_ok  = 1'b1;
      end
      env.submit_job(running);
      env.write_descriptor(urgent, queued.cfg);
      wait_last_bin(running, 2000000);
      first = first_slot_cycle(urgent, running.number);
      if (sbk_hub::slots[last_slot_index(urgent, running.number)].cycle - first > taken_span)
        taken_span = sbk_hub::slots[last_slot_index(urgent, running.number)].cycle - first;
      submit_staged(queued, setup);

      case (r)
        OVERLAP_ABORT_SUBMIT, OVERLAP_ABORT_START: begin
          running.abort_or_flush = 1'b1;
          queued.abort_or_flush  = 1'b1;
          if (r == OVERLAP_ABORT_START) wait_first_slot(urgent, queued.number, 2000000, started);
          abort_staged(urgent, abort_setup);
          if (r == OVERLAP_ABORT_START && last_bin_commit(running) != 0 && last_bin_commit(running) < started)
            `SBK_ERROR(("priority_overlap: job %0d took its first slot at %0d, after the last bin of job %0d committed at %0d, so the jobs did not overlap",
                        queued.number, started, running.number, last_bin_commit(running)));
          round_jobs = '{running, queued};
          wait_matched(round_jobs, 2000000, "the aborted priority jobs");
          check_abort_status("running", running, abort_setup);
          check_abort_status("next", queued, abort_setup);
          if (queued.got[0][19:16] == STATUS_OK)
            `SBK_ERROR(("priority_overlap: round %0d, job %0d submitted before the abort ended OK", r,
                        queued.number));
        end
        OVERLAP_TIMEOUT: begin
          round_jobs = '{running, queued};
          wait_matched(round_jobs, 2000000, "the priority jobs under a timeout");
          check_timeout_status("running", running, units);
          check_timeout_status("next", queued, units);
          if (last_bin_commit(running) != 0
              && last_bin_commit(running) - first <= 1024 * units)
            `SBK_ERROR(("priority_overlap: the running job committed its last bin before its timeout of %0d units, so the case was not reached",
                        units));
          set_timeout(urgent, 0);
        end
        default: begin
          // RING_TAIL one ring behind the head leaves no entry free
          env.rings.reading[urgent] = 1'b0;
          true_tail = env.rings.tail[urgent];
          env.apb.transfer(1'b1, ctx_reg(urgent, CTX_RING_TAIL),
                           32'(true_tail - 16'(env.rings.entries(urgent))), unused, error, 1'b1);
          full_from = env.apb.setup_cycle;
          if (error) `SBK_ERROR(("priority_overlap: RING_TAIL write completed with PSLVERR"));
          sched_cycles(12000);
          env.rings.read_head(urgent, head);
          own_slots = slots_between(urgent, full_from + 2, sbk_hub::core_cycle, 1'b0);
          $display("[%0t] priority_overlap: ring full from cycle %0d, last bin of job %0d committed at %0d, next job's first slot at %0d, %0d slots of ctx %0d and %0d of ctx %0d meanwhile",
                   $time, full_from, running.number, last_bin_commit(running), first_slot_cycle(urgent, queued.number),
                   own_slots, urgent, slots_between(other, full_from, sbk_hub::core_cycle, 1'b0), other);
          if (head != env.rings.head[urgent])
            `SBK_ERROR(("priority_overlap: RING_HEAD moved from %0d to %0d with no entry free", env.rings.head[urgent],
                        head));
          if (own_slots != 0) begin
            `SBK_ERROR(("priority_overlap: ctx %0d took %0d slots with no ring entry free", urgent, own_slots));
            show_slots(full_from, sbk_hub::core_cycle);
          end
          if (slots_between(other, full_from, sbk_hub::core_cycle, 1'b0) == 0)
            `SBK_ERROR(("priority_overlap: ctx %0d got no slot while the priority ring was full", other));
          if (last_bin_commit(running) != 0 && last_bin_commit(running) < full_from)
            `SBK_ERROR(("priority_overlap: the last bin committed before the RING_TAIL write, so the case was not reached"));
          env.apb.write_ok(ctx_reg(urgent, CTX_RING_TAIL), 32'(true_tail));
          env.rings.reading[urgent] = 1'b1;
          round_jobs = '{running, queued};
          wait_matched(round_jobs, 2000000, "the priority jobs behind the full ring");
        end
      endcase

      // the context runs on
      after = short_job($sformatf("priority_overlap_after_%0d", r), urgent, 1, 2, 1'b1);
      env.submit_job(after);
      round_jobs = '{after};
      wait_matched(round_jobs, 2000000, "the job after the overlap");
      if (after.got[0][19:16] != STATUS_OK)
        `SBK_ERROR(("priority_overlap: round %0d, the job after the overlap ended with status %0d", r,
                    after.got[0][19:16]));
      checks++;
    end
    stop_reader();
    if (matched_records(other) == 0)
      `SBK_ERROR(("priority_overlap: ctx %0d has no record equal to the model", other));
  endtask

  // ===========================================================================
  // Oldest unserved priority job that cannot issue
  // ===========================================================================

  // Priority context X has a one-entry ring that is not read, and its second
  // job has begun and waits for a first slot that it cannot take. Priority
  // contexts C and D run backlogged jobs and take slots in turn. Priority
  // context B then submits a one-bin job in each round, at a random point of
  // a slot. B's job has begun and waits for its first slot, so it goes ahead
  // of the turn among C and D, and no bin of another context may be kept
  // between B's begin and its first slot. A noise pass is let through,
  // because it is the first slot of a job that may have begun before B's.
  // The same rounds run again once X's ring has been read and its jobs have
  // ended.
  task automatic test_priority_blocked_oldest();
    localparam int ROUNDS       = 4;
    localparam int BEGIN_MARGIN = 256;
    int              order[CTX];
    int              blocked;
    int              urgent;
    int              runners[2];
    int              late[2];
    int              kept;
    sbk_job          filler;
    sbk_job          stuck;
    sbk_job          job;
    sbk_job          round_jobs[$];
    bit   [15:0]     head;
    bit   [15:0]     empty_head;
    longint unsigned began;
    longint unsigned setup;
    longint unsigned started;

    if (!offload) $fatal(1, "priority_blocked_oldest runs in the offload build");
    load_l5();
    foreach (order[c]) order[c] = c;
    order.shuffle();
    blocked    = order[0];
    urgent     = order[1];
    runners[0] = order[2];
    runners[1] = order[3];
    foreach (order[c]) set_setup(c, 1, 1'b1);
    $display("[%0t] priority_blocked_oldest: blocked ctx %0d, urgent ctx %0d, running ctx %0d and %0d", $time,
             blocked, urgent, runners[0], runners[1]);

    // one-entry ring of X filled by its first record
    env.rings.setup(blocked, env.rings.base[blocked], 0);
    env.rings.reading[blocked] = 1'b0;
    empty_head = env.rings.head[blocked];
    filler = short_job("priority_blocked_oldest_filler", blocked, 1, 2, 1'b1);
    stuck  = short_job("priority_blocked_oldest_stuck", blocked, 1, 2, 1'b1);
    env.submit_job(filler);
    env.submit_job(stuck);
    began = sbk_hub::core_cycle;
    do begin
      sched_cycles(200);
      env.rings.read_head(blocked, head);
      if (sbk_hub::core_cycle - began > 2000000) $fatal(1, "priority_blocked_oldest: the ring of ctx %0d never filled", blocked);
    end while (head == empty_head);

    // backlogged priority contexts
    refill_bins  = 6;
    refill_k     = 2;
    refill_pilot = 1'b1;
    foreach (runners[r]) begin
      for (int n = 0; n < 2; n++)
        submit_counted(short_job($sformatf("priority_blocked_oldest_c%0d_%0d", runners[r], n), runners[r],
                                 refill_bins, refill_k, refill_pilot));
      refill[runners[r]] = 1'b1;
    end
    start_reader();
    sched_cycles(20000);
    if (first_slot_index(blocked, stuck.number) >= 0)
      $fatal(1, "priority_blocked_oldest: ctx %0d job %0d took a slot with its ring full", blocked, stuck.number);

    foreach (late[phase]) begin
      late[phase] = 0;
      if (phase == 1) begin
        env.rings.reading[blocked] = 1'b1;
        round_jobs = '{filler, stuck};
        wait_matched(round_jobs, 2000000, "the blocked context's jobs");
      end
      for (int r = 0; r < ROUNDS; r++) begin
        sched_cycles($urandom_range(6000, 0));
        job = short_job($sformatf("priority_blocked_oldest_urgent_%0d_%0d", phase, r), urgent, 1, 2, 1'b1);
        env.write_descriptor(urgent, job.cfg);
        submit_staged(job, setup);
        wait_first_slot(urgent, job.number, 2000000, started);
        kept = 0;
        foreach (sbk_hub::slots[i])
          if (sbk_hub::slots[i].cycle > setup + BEGIN_MARGIN && sbk_hub::slots[i].cycle < started
              && !sbk_hub::slots[i].tag.noise && !slot_run_again(i))
            kept++;
        $display("[%0t] priority_blocked_oldest: %s, round %0d, ctx %0d job %0d first slot %0d cycles after its submission, %0d bins of other contexts kept before it",
                 $time, (phase == 0) ? "ctx blocked" : "ctx read", r, urgent, job.number, started - setup, kept);
        if (kept != 0) begin
          `SBK_ERROR(("priority_blocked_oldest: %s, round %0d, %0d bins of other priority contexts were kept while ctx %0d job %0d had begun and waited for its first slot",
                      (phase == 0) ? "ctx blocked" : "ctx read", r, kept, urgent, job.number));
          show_slots(setup, started);
          late[phase]++;
        end
        round_jobs = '{job};
        wait_matched(round_jobs, 2000000, "the urgent job");
        checks++;
      end
    end
    $display("[%0t] priority_blocked_oldest: %0d late starts of %0d with ctx %0d blocked, %0d of %0d once it was read",
             $time, late[0], ROUNDS, blocked, late[1], ROUNDS);
    stop_reader();
  endtask

  // ===========================================================================
  // Priority kill of another priority context's last bin
  // ===========================================================================

  // Every context has the priority bit. In each round one context runs a
  // two-bin job, and once the sequencer has taken its last bin behind bin 0,
  // another context submits a one-bin job. The new job must start within
  // one slot of its submission with no slot kept in between, the last bin
  // must have been killed and run again, and both records must equal the
  // model. Each context submits in turn against two other contexts.
  task automatic test_priority_last_kill();
    localparam int ROUNDS = 8;
    int              urgent;
    int              running_ctx;
    int              index;
    int              kept;
    int              late;
    sbk_job          running;
    sbk_job          job;
    sbk_job          round_jobs[$];
    longint unsigned slot_time;
    longint unsigned setup;
    longint unsigned started;
    longint unsigned began;

    if (!offload) $fatal(1, "priority_last_kill runs in the offload build");
    load_l5();
    for (int c = 0; c < CTX; c++) set_setup(c, 1, 1'b1);
    start_reader();

    late = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      urgent      = r % CTX;
      running_ctx = (urgent + 1 + r / CTX) % CTX;
      running     = short_job($sformatf("priority_last_kill_running_%0d", r), running_ctx, 2, 2, 1'b1);
      job         = short_job($sformatf("priority_last_kill_urgent_%0d", r), urgent, 1, 2, 1'b1);
      env.write_descriptor(urgent, job.cfg);
      env.submit_job(running);

      // the last bin taken behind bin 0
      began = sbk_hub::core_cycle;
      while (!(speculative_now() && sbk_hub::slots[$].tag.ctx == 2'(running_ctx)
               && sbk_hub::slots[$].tag.job == 8'(running.number) && sbk_hub::slots[$].tag.bin == 1)) begin
        @(posedge env.sys.core_clk);
        if (sbk_hub::core_cycle - began > 2000000)
          $fatal(1, "priority_last_kill: ctx %0d job %0d never took its last bin behind bin 0", running_ctx,
                 running.number);
      end
      index = sbk_hub::slots.size() - 1;
      submit_staged(job, setup);
      wait_first_slot(urgent, job.number, 2000000, started);
      slot_time = first_slot_cycle_of_bin(running_ctx, running.number, 1)
                - first_slot_cycle_of_bin(running_ctx, running.number, 0);
      round_jobs = '{running, job};
      wait_matched(round_jobs, 2000000, "the round's jobs");

      kept = 0;
      foreach (sbk_hub::slots[i])
        if (sbk_hub::slots[i].cycle > setup && sbk_hub::slots[i].cycle < started && !slot_run_again(i)) kept++;
      $display("[%0t] priority_last_kill: round %0d, ctx %0d job %0d first slot %0d cycles after its submission, last bin of ctx %0d %s, %0d slots kept between, one slot %0d",
               $time, r, urgent, job.number, started - setup, running_ctx,
               slot_run_again(index) ? "run again" : "kept", kept, slot_time);
      if (!slot_run_again(index) || kept != 0 || started - setup > slot_time) begin
        `SBK_ERROR(("priority_last_kill: round %0d, ctx %0d job %0d started %0d cycles after its submission with %0d slots kept between, one slot is %0d",
                    r, urgent, job.number, started - setup, kept, slot_time));
        show_slots(setup, started);
        late++;
      end

      foreach (round_jobs[j])
        if (round_jobs[j].got[0][19:16] != STATUS_OK)
          `SBK_ERROR(("priority_last_kill: round %0d, ctx %0d job %0d ended with status %0d", r, round_jobs[j].ctx,
                      round_jobs[j].number, round_jobs[j].got[0][19:16]));
      checks++;
    end
    $display("[%0t] priority_last_kill: %0d late starts in %0d", $time, late, ROUNDS);
    stop_reader();
  endtask
