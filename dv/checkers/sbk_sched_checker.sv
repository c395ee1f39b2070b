// =============================================================================
// sbk_sched_checker.sv : assertions on queues, slots, credits and jobs
// =============================================================================

module sbk_sched_checker
  import sbk_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       submit_valid,
    input logic          [     CTX_W-1:0]             submit_ctx,
    input logic                                       submit_done,
    input sbk_submit_e                                submit_status,
    input logic          [     JOB_W-1:0]             submit_job,
    input logic          [       CTX-1:0][       2:0] queued,
    input logic          [       CTX-1:0]             active,
    input logic                                       slot_valid,
    input logic                                       slot_ready,
    input sbk_slot_cmd_t                              slot_cmd,
    input logic                                       start_valid,
    input logic                                       start_ready,
    input sbk_tag_t                                   start_tag,
    input logic                                       end_valid,
    input logic                                       end_ready,
    input sbk_tag_t                                   end_tag,
    input sbk_status_e                                end_status,
    input logic                                       done_valid,
    input logic          [     CTX_W-1:0]             done_ctx,
    input logic                                       kill_valid,
    input logic          [     CTX_W-1:0]             kill_ctx,
    input logic          [     JOB_W-1:0]             kill_job,
    input logic                                       kill_whole,
    input logic          [SLOT_SEQ_W-1:0]             kill_first,
    input logic          [SLOT_SEQ_W-1:0]             kill_last,
    input logic                                       outcome_valid,
    input sbk_tag_t                                   outcome_tag,
    input logic                                       outcome_commit,
    input logic                                       error_valid,
    input sbk_tag_t                                   error_tag,
    input logic                                       seq_busy,
    input logic                                       seq_waiting,
    input logic                                       load,
    input logic                                       hold,
    input logic          [     CTX_W-1:0]             pick,
    input logic          [       CTX-1:0]             eligible,
    input sbk_ctx_cfg_t  [       CTX-1:0]             cfg,
    input logic          [       CTX-1:0]             held,
    input logic          [       CTX-1:0]             ring_room,
    input logic          [       CTX-1:0][WEIGHT_W:0] credits,
    input logic          [       CTX-1:0]             engine_end,
    input logic          [       CTX-1:0]             engine_kill,
    input logic          [       CTX-1:0]             engine_offer,
    input logic                                       begin_busy,
    input logic          [     CTX_W-1:0]             begin_ctx,
    input logic          [       CTX-1:0]             beginning,
    input logic          [     CTX_W-1:0]             turn,
    input logic          [       CTX-1:0]             early,
    input logic                                       check_finish,
    input logic          [ CODE_SETS-1:0]             check_sets,
    input logic          [           1:0]             check_slots,
    input logic          [ CODE_SETS-1:0]             code_busy,
    input logic          [           1:0]             slot_busy,
    input logic                                       abort_fire,
    input logic          [     CTX_W-1:0]             abort_ctx
);

  logic start_fire;
  logic end_fire;

  assign start_fire = start_valid && start_ready;
  assign end_fire   = end_valid && end_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert_slot_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid && !slot_ready |=> slot_valid && $stable(
      slot_cmd
  ))
  else $error("sbk_sched: slot command changed while waiting for ready");

  assert_start_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ))
  else $error("sbk_sched: job start changed while waiting for ready");

  assert_end_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_valid && !end_ready |=> end_valid && $stable(
      end_tag
  ))
  else $error("sbk_sched: job end changed while waiting for ready");

  assert_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |-> submit_valid)
  else $error("sbk_sched: submission answer without a request");

  assert_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |=> !submit_done)
  else $error("sbk_sched: submission answer longer than one cycle");

  assert_reset_quiet :
  assert property (
    @(posedge clk) !rst_n |=> !submit_done && !slot_valid && !start_valid && !end_valid &&
                              !kill_valid
  )
  else $error("sbk_sched: handshake active in reset");

  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {submit_done, slot_valid, start_valid, end_valid, kill_valid, queued, active}
  ))
  else $error("sbk_sched: unknown control output");

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] accepted;
  logic [CTX-1:0][      2:0] allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      allocated <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        allocated[c] <= allocated[c] +
                        3'(submit_done && submit_status == SUBMIT_ACCEPTED && submit_ctx == CTX_W'(c)) -
                        3'(done_valid && done_ctx == CTX_W'(c));
      end
      if (submit_done && submit_status == SUBMIT_ACCEPTED) begin
        accepted[submit_ctx] <= accepted[submit_ctx] + JOB_W'(1);
      end
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : g_context

    assert_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n) queued[c] <= 3'(QUEUE_DEPTH))
    else $error("sbk_sched: context %0d holds %0d entries", c, queued[c]);

    // An accepted entry is allocated in the cycle before its answer
    assert_queue_count :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      queued[c] == allocated[c] +
                   3'(submit_done && submit_status == SUBMIT_ACCEPTED && submit_ctx == CTX_W'(c))
    )
    else
      $error(
          "sbk_sched: context %0d reports %0d entries, %0d allocated", c, queued[c], allocated[c]
      );

    assert_free_allocated :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      done_valid && done_ctx == CTX_W'(c) |-> allocated[c] != '0
    )
    else $error("sbk_sched: record for context %0d with no entry", c);

  end

  assert_job_number :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    submit_done && submit_status == SUBMIT_ACCEPTED |-> submit_job == accepted[submit_ctx]
  )
  else $error("sbk_sched: job number %0d, expected %0d", submit_job, accepted[submit_ctx]);

  // An abort flushes only entries of its own context that were accepted
  // before it fired
  logic [CTX-1:0][JOB_W-1:0] abort_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_mark <= '0;
    end else if (abort_fire) begin
      abort_mark[abort_ctx] <= accepted[abort_ctx] +
                               JOB_W'(submit_done && submit_status == SUBMIT_ACCEPTED &&
                                      submit_ctx == abort_ctx);
    end
  end

  assert_flush_own :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_fire && end_status == STATUS_FLUSHED |->
        JOB_W'(abort_mark[end_tag.ctx] - end_tag.job - JOB_W'(1)) < JOB_W'(QUEUE_DEPTH)
  )
  else
    $error(
        "sbk_sched: context %0d flushed job %0d, accepted after its abort", end_tag.ctx, end_tag.job
    );

  // ===========================================================================
  // Named code sets and slots
  // ===========================================================================

  // A context holds at most QUEUE_DEPTH jobs with consecutive numbers, so the
  // low job bits name the reference entry. Records are freed in job order.
  localparam int KEY_W = $clog2(QUEUE_DEPTH);

  logic [CTX-1:0][      JOB_W-1:0]                freed;
  logic [CTX-1:0][QUEUE_DEPTH-1:0]                live;
  logic [CTX-1:0][QUEUE_DEPTH-1:0][CODE_SETS-1:0] live_sets;
  logic [CTX-1:0][QUEUE_DEPTH-1:0][          1:0] live_slots;
  logic          [  CODE_SETS-1:0]                named_sets;
  logic          [            1:0]                named_slots;
  logic                                           accept_now;
  logic          [  CODE_SETS-1:0]                busy_sets;
  logic          [            1:0]                busy_slots;

  assign accept_now = submit_done && submit_status == SUBMIT_ACCEPTED;

  always_ff @(posedge clk) begin
    if (check_finish) begin
      named_sets  <= check_sets;
      named_slots <= check_slots;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed <= '0;
      live  <= '0;
    end else begin
      if (accept_now) begin
        live[submit_ctx][submit_job[KEY_W-1:0]]       <= 1'b1;
        live_sets[submit_ctx][submit_job[KEY_W-1:0]]  <= named_sets;
        live_slots[submit_ctx][submit_job[KEY_W-1:0]] <= named_slots;
      end
      if (done_valid) begin
        freed[done_ctx] <= freed[done_ctx] + JOB_W'(1);
        live[done_ctx][freed[done_ctx][KEY_W-1:0]] <= 1'b0;
      end
    end
  end

  always_comb begin
    busy_sets  = accept_now ? named_sets : '0;
    busy_slots = accept_now ? named_slots : '0;
    for (int c = 0; c < CTX; c++) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (live[c][e]) begin
          busy_sets  |= live_sets[c][e];
          busy_slots |= live_slots[c][e];
        end
      end
    end
  end

  // A set or slot named by a job is busy from its acceptance until its
  // record is freed, and no longer
  assert_named_busy :
  assert property (
    @(posedge clk) disable iff (!rst_n) code_busy == busy_sets && slot_busy == busy_slots
  )
  else
    $error(
        "sbk_sched: code sets %h and slots %b busy, named %h and %b",
        code_busy,
        slot_busy,
        busy_sets,
        busy_slots
    );

  // ===========================================================================
  // Job life, per context
  // ===========================================================================

  logic [CTX-1:0]            job_running;
  logic [CTX-1:0][JOB_W-1:0] job_number;
  logic [CTX-1:0][JOB_W-1:0] started;
  logic [CTX-1:0][JOB_W-1:0] ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_running <= '0;
      job_number  <= '0;
      started     <= '0;
      ended       <= '0;
    end else begin
      if (end_fire) begin
        ended[end_tag.ctx] <= ended[end_tag.ctx] + JOB_W'(1);
        if (end_status != STATUS_FLUSHED) job_running[end_tag.ctx] <= 1'b0;
        else started[end_tag.ctx] <= started[end_tag.ctx] + JOB_W'(1);
      end
      if (start_fire) begin
        job_running[start_tag.ctx] <= 1'b1;
        job_number[start_tag.ctx]  <= start_tag.job;
        started[start_tag.ctx]     <= started[start_tag.ctx] + JOB_W'(1);
      end
    end
  end

  assert_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !job_running[start_tag.ctx])
  else $error("sbk_sched: context %0d started a job while another runs", start_tag.ctx);

  // The peak unit builds a record from its context's state when it takes
  // the end, and a job start clears that state
  assert_start_after_end :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_valid |-> !(end_valid && end_tag.ctx == start_tag.ctx) && !engine_end[start_tag.ctx]
  )
  else
    $error(
        "sbk_sched: context %0d started job %0d before the peak unit took its last end",
        start_tag.ctx,
        start_tag.job
    );

  assert_start_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_fire |-> start_tag.job == started[start_tag.ctx]
  )
  else
    $error(
        "sbk_sched: context %0d started job %0d out of queue order", start_tag.ctx, start_tag.job
    );

  // Every accepted job ends exactly once, in queue order, started or flushed
  assert_end_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_fire |-> end_tag.job == ended[end_tag.ctx] && ended[end_tag.ctx] != accepted[end_tag.ctx]
  )
  else $error("sbk_sched: context %0d ended job %0d out of queue order", end_tag.ctx, end_tag.job);

  assert_end_running :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_fire |-> (end_status == STATUS_FLUSHED) ? !job_running[end_tag.ctx] &&
                                                  !(start_valid && start_tag.ctx == end_tag.ctx)
                                                : job_running[end_tag.ctx] &&
                                                  end_tag.job == job_number[end_tag.ctx]
  )
  else $error("sbk_sched: job end of context %0d without a matching start", end_tag.ctx);

  assert_slot_job :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid |-> job_running[slot_cmd.tag.ctx] && slot_cmd.tag.job == job_number[slot_cmd.tag.ctx]
  )
  else $error("sbk_sched: slot command outside a running job");

  assert_noise_command :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid && slot_cmd.tag.noise |-> !slot_cmd.new_job && !slot_cmd.last_bin &&
                                         slot_cmd.tag.bin == '0
  )
  else $error("sbk_sched: malformed noise-pass command");

  assert_kill_job :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    kill_valid |-> job_running[kill_ctx] && kill_job == job_number[kill_ctx]
  )
  else $error("sbk_sched: kill outside a running job");

  // ===========================================================================
  // Slot decisions
  // ===========================================================================

  // One decision per boundary: an offer never replaces another, a bin of the
  // running job is offered only while no slot waits, and any other command
  // only to an empty sequencer.
  assert_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !slot_valid && !seq_waiting)
  else $error("sbk_sched: slot offered over another");

  assert_switch_empty :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid && slot_ready && (slot_cmd.new_job || slot_cmd.tag.noise) |-> !seq_busy
  )
  else $error("sbk_sched: new job given to a busy sequencer");

  logic priority_ready;

  always_comb begin
    priority_ready = 1'b0;
    for (int c = 0; c < CTX; c++) priority_ready |= eligible[c] && cfg[c].high_priority;
  end

  assert_priority_first :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    load && priority_ready |-> cfg[pick].high_priority
  )
  else $error("sbk_sched: context %0d served before a priority context", pick);

  assert_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> eligible[pick])
  else $error("sbk_sched: context %0d served while held, full or without a slot", pick);

  // A job engine ends its job only once its kills are granted and no
  // command of the context waits on the slot interface (also proved on the
  // engine alone by formal/sched_job.sby).
  for (genvar c = 0; c < CTX; c++) begin : g_engine
    assert_end_clean :
    assert property (
      @(posedge clk) disable iff (!rst_n) engine_end[c] |-> !engine_kill[c] && !engine_offer[c]
    )
    else $error("sbk_sched: context %0d ends a job with a kill or a command pending", c);
  end

  // The one-hot copy of the context being begun
  assert_beginning :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beginning == (begin_busy ? CTX'(1) << begin_ctx : CTX'(0))
  )
  else $error("sbk_sched: beginning %b does not name context %0d", beginning, begin_ctx);

  for (genvar c = 0; c < CTX; c++) begin : g_credits
    assert_credits_bounded :
    assert property (
      @(posedge clk) disable iff (!rst_n) credits[c] <= (WEIGHT_W + 1)'((1 << WEIGHT_W) - 1)
    )
    else $error("sbk_sched: context %0d holds %0d credits", c, credits[c]);
  end

  // ===========================================================================
  // Slot numbers
  // ===========================================================================

  // Numbers follow each other per context, and a preempted slot's number is
  // taken again by the next slot. Counted from the job's last outcome, at
  // most SLOTS_IN_FLIGHT numbers are stamped, so none wraps onto a slot that
  // can still send a result.
  logic [  CTX-1:0][SLOT_SEQ_W-1:0] stamp_next;
  logic [  CTX-1:0][SLOT_SEQ_W-1:0] stamp_oldest;
  logic [  CTX-1:0]                 stamp_known;
  logic [  CTX-1:0]                 newest_cut;
  logic                             slot_accept;
  logic [CTX_W-1:0]                 slot_ctx;

  assign slot_accept = slot_valid && slot_ready;
  assign slot_ctx    = slot_cmd.tag.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_known <= '0;
      newest_cut  <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (start_fire && start_tag.ctx == CTX_W'(c)) stamp_known[c] <= 1'b0;
        if (outcome_valid && outcome_tag.ctx == CTX_W'(c))
          stamp_oldest[c] <= outcome_tag.seq + SLOT_SEQ_W'(1);
      end
      // a kill that cuts the newest number
      if (kill_valid && (kill_whole || seq_within(
              stamp_next[kill_ctx] - SLOT_SEQ_W'(1), kill_first, kill_last
          )))
        newest_cut[kill_ctx] <= 1'b1;
      if (slot_accept) begin
        newest_cut[slot_ctx] <= 1'b0;
        stamp_next[slot_ctx] <= slot_cmd.tag.seq + SLOT_SEQ_W'(1);
        if (!stamp_known[slot_ctx]) begin
          stamp_known[slot_ctx]  <= 1'b1;
          stamp_oldest[slot_ctx] <= slot_cmd.tag.seq;
        end
      end
    end
  end

  assert_slot_window :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_accept && stamp_known[slot_ctx] |->
      SLOT_SEQ_W'(slot_cmd.tag.seq - stamp_oldest[slot_ctx]) < SLOT_SEQ_W'(SLOTS_IN_FLIGHT)
  )
  else $error("sbk_sched: context %0d stamps slot %0d past the window", slot_ctx, slot_cmd.tag.seq);

  assert_slot_number :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_accept && stamp_known[slot_ctx] |->
      slot_cmd.tag.seq == stamp_next[slot_ctx] ||
      slot_cmd.tag.seq == stamp_next[slot_ctx] - SLOT_SEQ_W'(1)
  )
  else $error("sbk_sched: context %0d slot number %0d out of order", slot_ctx, slot_cmd.tag.seq);

  // A number is given back only by a preempted slot, which no kill has cut
  assert_slot_reuse :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_accept && stamp_known[slot_ctx] &&
      slot_cmd.tag.seq == stamp_next[slot_ctx] - SLOT_SEQ_W'(1) |-> !newest_cut[slot_ctx]
  )
  else
    $error(
        "sbk_sched: context %0d stamps slot %0d again after a kill cut it",
        slot_ctx,
        slot_cmd.tag.seq
    );

  // ===========================================================================
  // Priority jobs not yet served
  // ===========================================================================

  // Jobs accepted and neither begun nor flushed, and a begun job whose
  // first slot has not been taken. An abort flushes the entries waiting
  // when it fires and stops a job before its first slot. A submission done
  // in the abort's cycle had its entry allocated a cycle earlier, so it is
  // flushed with the others.
  logic [CTX-1:0][2:0] unbegun;
  logic [CTX-1:0]      unserved;
  logic [CTX-1:0]      priority_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unbegun  <= '0;
      unserved <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (abort_fire && abort_ctx == CTX_W'(c)) begin
          unbegun[c] <= '0;
        end else begin
          unbegun[c] <= unbegun[c] + 3'(accept_now && submit_ctx == CTX_W'(c)) -
                        3'(start_fire && start_tag.ctx == CTX_W'(c));
        end

        if (start_fire && start_tag.ctx == CTX_W'(c)) unserved[c] <= 1'b1;
        else if ((slot_accept && slot_ctx == CTX_W'(c)) || (abort_fire && abort_ctx == CTX_W'(c)))
          unserved[c] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      priority_pending[c] = cfg[c].high_priority && !held[c] && ring_room[c] &&
                            (unbegun[c] != '0 || unserved[c]);
    end
  end

  // The slot boundary waits for a priority job that is accepted but not
  // ready yet, so that it starts within one slot
  assert_priority_waits :
  assert property (
    @(posedge clk) disable iff (!rst_n) load && priority_pending != '0 |-> cfg[pick].high_priority
  )
  else $error("sbk_sched: context %0d served while a priority job waits to begin", pick);

  // ===========================================================================
  // Priority jobs with bins left
  // ===========================================================================

  // A started priority job has bins left until its last bin is taken, and
  // again after a discard, which runs the discarded bin once more. An abort,
  // a read error or a whole-job kill stops that count, because the job may
  // end short of its last bin. A timeout stops the job a cycle before its
  // kill is seen here, so a context with a timeout set is left out.
  logic [CTX-1:0] bins_left;
  logic [CTX-1:0] stopped;
  logic [CTX-1:0] priority_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bins_left <= '0;
      stopped   <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (start_fire && start_tag.ctx == CTX_W'(c)) begin
          bins_left[c] <= 1'b1;
          stopped[c]   <= 1'b0;
        end else if ((abort_fire && abort_ctx == CTX_W'(c)) ||
                     (error_valid && error_tag.ctx == CTX_W'(c)) ||
                     (kill_valid && kill_whole && kill_ctx == CTX_W'(c)) ||
                     (end_fire && end_tag.ctx == CTX_W'(c))) begin
          bins_left[c] <= 1'b0;
          stopped[c]   <= 1'b1;
        end else if (outcome_valid && !outcome_commit && outcome_tag.ctx == CTX_W'(c) &&
                     !stopped[c]) begin
          bins_left[c] <= 1'b1;
        end else if (slot_accept && slot_ctx == CTX_W'(c) && slot_cmd.last_bin) begin
          bins_left[c] <= 1'b0;
        end
      end
    end
  end

  logic [CTX-1:0] priority_configured;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      priority_configured[c] = cfg[c].high_priority;
      priority_running[c] = cfg[c].high_priority && cfg[c].timeout == '0 && !held[c] &&
                            ring_room[c] && bins_left[c];
    end
  end

  // The ring room follows the ring error a cycle late, so a held context
  // can have room only in its first held cycle. The hold and the slot
  // choice therefore test both.
  for (genvar c = 0; c < CTX; c++) begin : g_held
    assert_held_room :
    assert property (@(posedge clk) disable iff (!rst_n) held[c] && ring_room[c] |-> !$past(held[c]))
    else $error("sbk_sched: context %0d is held and has ring room", c);
  end

  // Only a priority context that is neither held nor full holds the
  // boundary
  assert_hold_owner :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hold |-> (priority_configured & ~held & ring_room) != '0
  )
  else $error("sbk_sched: the boundary is held for a held or full priority context");

  // A running priority job with bins left holds the boundary while its next
  // slot is not ready, as while it drains after a discard
  assert_priority_running :
  assert property (
    @(posedge clk) disable iff (!rst_n) load && priority_running != '0 |-> cfg[pick].high_priority
  )
  else $error("sbk_sched: context %0d served while a priority job has bins left", pick);

  // ===========================================================================
  // Early turns
  // ===========================================================================

  assert_one_early :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(early))
  else $error("sbk_sched: contexts %b took their turns early", early);

  assert_early_not_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !early[turn])
  else $error("sbk_sched: context %0d holds the turn it took early", turn);

  for (genvar c = 0; c < CTX; c++) begin : g_early
    assert_early_weight :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      $rose(early[c]) |-> $past(load) && $past(cfg[c].weight) <= WEIGHT_W'(1)
    )
    else $error("sbk_sched: context %0d of weight %0d took its turn early", c, $past(cfg[c].weight));
  end

endmodule

bind sbk_sched sbk_sched_checker u_sched_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .submit_valid (submit.valid),
    .submit_ctx   (submit.ctx),
    .submit_done  (submit.done),
    .submit_status(submit.status),
    .submit_job   (submit.job),
    .queued       (submit.queued),
    .active       (submit.active),
    .slot_valid   (slots.valid),
    .slot_ready   (slots.ready),
    .slot_cmd     (slots.cmd),
    .start_valid  (jobs.start_valid),
    .start_ready  (jobs.start_ready),
    .start_tag    (jobs.start_tag),
    .end_valid    (jobs.end_valid),
    .end_ready    (jobs.end_ready),
    .end_tag      (jobs.end_tag),
    .end_status   (jobs.end_status),
    .done_valid   (jobs.done_valid),
    .done_ctx     (jobs.done_ctx),
    .kill_valid   (kill.valid),
    .kill_ctx     (kill.tag.ctx),
    .kill_job     (kill.tag.job),
    .kill_whole   (kill.whole_job),
    .kill_first   (kill.tag.seq),
    .kill_last    (kill.last_seq),
    .outcome_valid(jobs.bin_valid),
    .outcome_tag  (jobs.bin_tag),
    .outcome_commit(jobs.bin_commit),
    .error_valid  (error.valid),
    .error_tag    (error.tag),
    .seq_busy     (slots.busy),
    .seq_waiting  (slots.waiting),
    .load         (load),
    .hold         (priority_hold),
    .pick         (pick),
    .eligible     (eligible),
    .cfg          (contexts.cfg),
    .held         (contexts.held),
    .ring_room    (contexts.ring_room),
    .credits      (credits),
    .engine_end   (job_end_req),
    .engine_kill  (job_kill_req),
    .engine_offer (job_offer_pending),
    .begin_busy   (begin_state != BEGIN_IDLE),
    .begin_ctx    (begin_ctx),
    .beginning    (beginning),
    .turn         (turn),
    .early        (early),
    .check_finish (check_finish),
    .check_sets   (check_sets),
    .check_slots  (check_slots),
    .code_busy    (submit.code_busy),
    .slot_busy    (submit.slot_busy),
    .abort_fire   (abort_fire),
    .abort_ctx    (contexts.abort_ctx)
);
