  // ===========================================================================
  // Idle FFT cycles at job boundaries
  // ===========================================================================

  // Cycles of a monitor's runs in [from, to)
  function longint unsigned run_cycles(ref sbk_cycle_run_t runs[$], input longint unsigned from,
                                       input longint unsigned to);
    longint unsigned count;
    longint unsigned first;
    longint unsigned last;
    count = 0;
    foreach (runs[i]) begin
      if (runs[i].last < from || runs[i].first >= to) continue;
      first = (runs[i].first < from) ? from : runs[i].first;
      last  = (runs[i].last >= to) ? to - 1 : runs[i].last;
      count += last - first + 1;
    end
    return count;
  endfunction

  // First forward frame of a slot taken at or after a cycle, -1 when none
  function longint fft_first_frame(sbk_tag_t tag, longint unsigned from);
    foreach (sbk_hub::fft_frames[i])
      if (sbk_hub::fft_frames[i].cycle >= from && !sbk_hub::fft_frames[i].inverse &&
          sbk_hub::fft_frames[i].tag.ctx == tag.ctx && sbk_hub::fft_frames[i].tag.job == tag.job &&
          sbk_hub::fft_frames[i].tag.bin == tag.bin && sbk_hub::fft_frames[i].tag.noise == tag.noise)
        return longint'(sbk_hub::fft_frames[i].cycle);
    return -1;
  endfunction

  // Jobs of a context submitted before a cycle
  function int submitted_before(int ctx, longint unsigned cycle);
    int count;
    count = 0;
    foreach (submissions[i]) count += (submissions[i].ctx == ctx && submissions[i].cycle < cycle);
    return count;
  endfunction

  // A span runs from the cycle in which the sequencer takes a slot to the
  // first FFT beat of the next slot taken, and counts where that slot's job
  // was already submitted. It is a boundary when the first slot is the last
  // of its job. Idle cycles take no FFT beat, and empty cycles find the
  // sequencer without a slot and none offered.
  localparam int SPAN_BOUNDARY = 0;
  localparam int SPAN_SWITCH   = 1;
  localparam int SPAN_SAME     = 2;

  task automatic test_boundary_idle(int active);
    int              weights[CTX];
    int              target;
    int              last_of[int];
    int              spans[3];
    longint unsigned idle[3];
    longint unsigned empty[3];
    longint unsigned idle_max[3];
    string           kinds[3];
    longint unsigned began;
    longint unsigned refilled;
    longint unsigned span_idle;
    longint unsigned span_empty;
    longint unsigned run_first;
    longint unsigned run_last;
    longint unsigned run_idle;
    longint          next_beat;

    if (!offload) $fatal(1, "%s runs in the offload build", name);
    weights = '{4, 2, 1, 1};
    load_l5();
    for (int c = 0; c < active; c++) set_setup(c, weights[c], 1'b0);

    // three jobs queued per context, one more for each record
    if (!$value$plusargs("SBK_BINS=%d", refill_bins)) refill_bins = 12;
    refill_k     = 1;
    refill_pilot = 1'b1;
    for (int n = 0; n < 3; n++)
      for (int c = 0; c < active; c++)
        submit_counted(short_job($sformatf("%s_c%0d_%0d", name, c, n), c, refill_bins, refill_k, refill_pilot));
    for (int c = 0; c < active; c++) refill[c] = 1'b1;
    start_reader();

    target = (refill_bins + 1) * ((active == 1) ? 8 : 16);
    began  = sbk_hub::core_cycle;
    while (sbk_hub::slots.size() < target) begin
      sched_cycles(1000);
      if (sbk_hub::core_cycle - began > 64'd20_000_000) $fatal(1, "%s: only %0d slots issued", name, sbk_hub::slots.size());
    end
    refilled = sbk_hub::core_cycle;
    stop_reader();
    if (sbk_hub::fft_frames.size() == 0) $fatal(1, "%s: the FFT monitor saw no frame", name);

    // last slot taken of every job
    foreach (sbk_hub::slots[i]) last_of[int'(sbk_hub::slots[i].tag.ctx) * 256 + int'(sbk_hub::slots[i].tag.job)] = i;

    // spans that begin while the queues are refilled
    kinds = '{"boundary", "switch", "same job"};
    foreach (spans[k]) begin
      spans[k]    = 0;
      idle[k]     = 0;
      empty[k]    = 0;
      idle_max[k] = 0;
    end
    run_first = 0;
    run_last  = 0;
    for (int i = 0; i + 1 < sbk_hub::slots.size(); i++) begin
      sbk_slot_event_t slot;
      sbk_slot_event_t next;
      int              kind;
      slot = sbk_hub::slots[i];
      next = sbk_hub::slots[i+1];
      if (slot.cycle >= refilled) break;
      if (int'(next.tag.job) >= submitted_before(int'(next.tag.ctx), slot.cycle)) continue;
      next_beat = fft_first_frame(next.tag, next.cycle);
      if (next_beat < 0) begin
        `SBK_ERROR(("%s: slot %0d (ctx %0d job %0d bin %0d) sent no frame to the FFT", name, i + 1,
                    next.tag.ctx, next.tag.job, next.tag.bin));
        continue;
      end

      span_idle  = longint'(next_beat) - slot.cycle - run_cycles(sbk_hub::fft_busy, slot.cycle, longint'(next_beat));
      span_empty = run_cycles(sbk_hub::slot_empty, slot.cycle, next.cycle);
      if (last_of[int'(slot.tag.ctx) * 256 + int'(slot.tag.job)] == i) kind = SPAN_BOUNDARY;
      else if (next.tag.ctx != slot.tag.ctx) kind = SPAN_SWITCH;
      else kind = SPAN_SAME;
      spans[kind]++;
      idle[kind]  += span_idle;
      empty[kind] += span_empty;
      if (span_idle > idle_max[kind]) idle_max[kind] = span_idle;
      if (run_first == 0) run_first = slot.cycle;
      run_last = longint'(next_beat);
      if (kind == SPAN_BOUNDARY)
        $display("[%0t] %s: boundary after ctx %0d job %0d at cycle %0d, next ctx %0d job %0d after %0d cycles, %0d idle, %0d empty",
                 $time, name, slot.tag.ctx, slot.tag.job, slot.cycle, next.tag.ctx, next.tag.job,
                 next.cycle - slot.cycle, span_idle, span_empty);
    end
    if (spans[SPAN_BOUNDARY] == 0) $fatal(1, "%s: no job boundary with queued work was seen", name);
    if (spans[SPAN_SAME] == 0) $fatal(1, "%s: no slot followed by one of its own job was seen", name);
    if (active > 1 && (spans[SPAN_BOUNDARY] < 8 || spans[SPAN_SWITCH] == 0))
      `SBK_ERROR(("%s: %0d boundaries and %0d context switches seen", name, spans[SPAN_BOUNDARY], spans[SPAN_SWITCH]));

    // per span kind, and the whole run
    foreach (spans[k])
      if (spans[k] != 0)
        $display("[%0t] %s: %0d contexts, %-8s %3d spans, idle %7.1f mean %5d max, empty %7.1f mean", $time, name,
                 active, kinds[k], spans[k], real'(idle[k]) / spans[k], idle_max[k], real'(empty[k]) / spans[k]);
    run_idle = run_last - run_first - run_cycles(sbk_hub::fft_busy, run_first, run_last);
    $display("[%0t] %s: %0d contexts, %0d idle of %0d cycles with work queued, %0.1f per boundary", $time, name,
             active, run_idle, run_last - run_first, real'(run_idle) / spans[SPAN_BOUNDARY]);
    checks++;
  endtask

  // ===========================================================================
  // Priority job and abort during an early turn
  // ===========================================================================

  // Context 0 of weight 4 runs three-slot jobs, so its turn often reaches a
  // job boundary with a credit left. It then holds the turn, and context 1
  // of weight 1 takes its next turn early. While that early turn is
  // outstanding a priority job arrives on context 2, or context 1 or
  // context 0 is aborted. Every record is compared with the model.
  localparam int TURN_HOLDER = 0;
  localparam int TURN_EARLY  = 1;
  localparam int TURN_URGENT = 2;
  localparam int TURN_OTHER  = 3;

  // A slot of the early context, from a given index of the slot log, that
  // follows the holder's last bin of a job while the holder has taken fewer
  // slots in a row than its weight. Slots of the urgent context are passed
  // over. Returns -1 when there is none.
  function int early_slot_index(int from, int holder_weight, int bin_count);
    int previous;
    int run;
    for (int i = from; i < sbk_hub::slots.size(); i++) begin
      if (sbk_hub::slots[i].tag.ctx != 2'(TURN_EARLY)) continue;
      previous = i - 1;
      while (previous >= 0 && sbk_hub::slots[previous].tag.ctx == 2'(TURN_URGENT)) previous--;
      if (previous < 0 || sbk_hub::slots[previous].tag.ctx != 2'(TURN_HOLDER) ||
          sbk_hub::slots[previous].tag.noise || int'(sbk_hub::slots[previous].tag.bin) != bin_count - 1)
        continue;
      run = 0;
      for (int j = previous; j >= 0; j--) begin
        if (sbk_hub::slots[j].tag.ctx == 2'(TURN_URGENT)) continue;
        if (sbk_hub::slots[j].tag.ctx != 2'(TURN_HOLDER)) break;
        run++;
      end
      if (run < holder_weight) return i;
    end
    return -1;
  endfunction

  // Jobs of a context from a job number on may end ABORTED or FLUSHED
  function void mark_aborted(int ctx, int from_job);
    for (int i = 0; i < env.sb.pending[ctx].size(); i++)
      if (env.sb.pending[ctx][i].number >= from_job) env.sb.pending[ctx][i].abort_or_flush = 1'b1;
  endfunction

  task automatic test_priority_early_turn();
    localparam int ROUNDS = 6;
    localparam int BINS   = 2;
    int              weights[CTX];
    int              searched;
    int              early;
    int              holder_slot;
    int              target;
    int              first;
    int              last;
    int              slot_count;
    int              kept;
    int              aborts;
    int              urgent_rounds;
    sbk_job          job;
    longint unsigned setup;
    longint unsigned started;
    longint unsigned began;
    longint unsigned abort_cycle;

    if (!offload) $fatal(1, "priority_early_turn runs in the offload build");
    weights = '{4, 1, 1, 2};
    load_l5();
    for (int c = 0; c < CTX; c++) set_setup(c, weights[c], c == TURN_URGENT);

    // three jobs queued for every context but the urgent one, one more for each record
    refill_bins  = BINS;
    refill_k     = 1;
    refill_pilot = 1'b1;
    for (int n = 0; n < 3; n++)
      for (int c = 0; c < CTX; c++)
        if (c != TURN_URGENT)
          submit_counted(short_job($sformatf("priority_early_turn_c%0d_%0d", c, n), c, BINS, 1, 1'b1));
    for (int c = 0; c < CTX; c++) refill[c] = c != TURN_URGENT;
    start_reader();

    searched      = 0;
    aborts        = 0;
    urgent_rounds = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      target = (r % 3 == 1) ? TURN_EARLY : (r % 3 == 2) ? TURN_HOLDER : -1;
      if (target < 0) begin
        job = short_job($sformatf("priority_early_turn_urgent_%0d", r), TURN_URGENT, BINS, 1, 1'b1);
        env.write_descriptor(TURN_URGENT, job.cfg);
      end

      // a new early turn of context 1
      began = sbk_hub::core_cycle;
      searched = sbk_hub::slots.size();
      early = -1;
      while (early < 0) begin
        @(posedge env.sys.core_clk);
        early = early_slot_index(searched, weights[TURN_HOLDER], BINS);
        if (sbk_hub::core_cycle - began > 64'd2_000_000)
          $fatal(1, "priority_early_turn: round %0d found no early turn of ctx %0d", r, TURN_EARLY);
      end
      holder_slot = early - 1;
      while (sbk_hub::slots[holder_slot].tag.ctx != 2'(TURN_HOLDER)) holder_slot--;
      $display("[%0t] priority_early_turn: round %0d, ctx %0d job %0d %s %0d taken early at cycle %0d after ctx %0d job %0d bin %0d",
               $time, r, TURN_EARLY, sbk_hub::slots[early].tag.job,
               sbk_hub::slots[early].tag.noise ? "noise" : "bin", sbk_hub::slots[early].tag.bin,
               sbk_hub::slots[early].cycle, TURN_HOLDER, sbk_hub::slots[holder_slot].tag.job,
               sbk_hub::slots[holder_slot].tag.bin);

      if (target < 0) begin
        // the urgent job runs before any other slot, and all its slots in a row
        submit_staged(job, setup);
        wait_first_slot(TURN_URGENT, job.number, 2000000, started);
        while (last_slot_index(TURN_URGENT, job.number) < 0 ||
               sbk_hub::slots[last_slot_index(TURN_URGENT, job.number)].tag.noise ||
               int'(sbk_hub::slots[last_slot_index(TURN_URGENT, job.number)].tag.bin) != BINS - 1)
          @(posedge env.sys.core_clk);
        first      = first_slot_index(TURN_URGENT, job.number);
        last       = last_slot_index(TURN_URGENT, job.number);
        slot_count = slots_between(TURN_URGENT, setup, started, 1'b1);
        kept       = kept_slots_between(TURN_URGENT, setup, started);
        $display("[%0t] priority_early_turn: round %0d, urgent job %0d started %0d cycles after its submission, %0d other slots, %0d kept",
                 $time, r, job.number, started - setup, slot_count, kept);
        if (slot_count > 1 || kept != 0) begin
          `SBK_ERROR(("priority_early_turn: round %0d, %0d slots of other contexts before the urgent job, %0d of them not killed",
                      r, slot_count, kept));
          show_slots(setup, started);
        end
        slot_count = slots_between(TURN_URGENT, sbk_hub::slots[first].cycle, sbk_hub::slots[last].cycle, 1'b1);
        if (slot_count != 0)
          `SBK_ERROR(("priority_early_turn: round %0d, %0d slots of other contexts between the urgent job's slots",
                      r, slot_count));
        urgent_rounds++;
      end else begin
        // A refill submission in flight is let finish, so that none meets
        // the abort. The early context's running job, or the holder's last
        // job, and the jobs behind it may then end ABORTED or FLUSHED, and
        // every record read refills the context again.
        refill[target] = 1'b0;
        sched_cycles(500);
        abort_context(target, abort_cycle);
        mark_aborted(target, (target == TURN_EARLY) ? int'(sbk_hub::slots[early].tag.job)
                                                    : int'(sbk_hub::slots[holder_slot].tag.job));
        refill[target] = 1'b1;
        aborts++;
      end
      checks++;
    end
    stop_reader();

    if (urgent_rounds == 0 || aborts == 0)
      `SBK_ERROR(("priority_early_turn: %0d urgent rounds and %0d aborts", urgent_rounds, aborts));
    for (int c = 0; c < CTX; c++)
      if (matched_records(c) == 0)
        `SBK_ERROR(("priority_early_turn: ctx %0d has no record equal to the model", c));
  endtask
