// =============================================================================
// sbk_sched.sv : descriptor queues, slot scheduling, kills and job ends
// =============================================================================

module sbk_sched
  import sbk_pkg::*;
#(
    parameter bit RECEIVER = 1'b1
) (
    input logic                                           clk,
    input logic                                           rst_n,
          sbk_submit_if.sched                             submit,
          sbk_slot_if.source                              slots,
          sbk_job_if.sched                                jobs,
          sbk_kill_if.source                              kill,
          sbk_error_if.sink                               error,
          sbk_ctx_if.sched                                contexts,
    input sbk_slot_state_e    [           1:0]            slot_state,
    input logic               [           1:0][CTX_W-1:0] slot_owner,
    input logic                                           slot_joined,
    input logic                                           code_valid,
    input logic                                           code_ready,
    input logic               [CODE_SET_W-1:0]            code_set,
    input logic               [           8:0]            code_word,
    input logic               [ SEC_LEN_W-1:0]            code_length
);

  localparam int ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = ENTRY_W + 1;
  localparam int ADDR_W = CTX_W + ENTRY_W;
  localparam int DESC_W = $bits(sbk_desc_t);
  localparam int DESC_USED = 12;
  localparam int LENGTH_WORD = 324;
  localparam int CREDIT_W = WEIGHT_W + 1;
  localparam int TICK_W = $clog2(TIMEOUT_UNIT);

  typedef enum logic [2:0] {
    BEGIN_IDLE,
    BEGIN_READ,
    BEGIN_WAIT,
    BEGIN_LOAD,
    BEGIN_START
  } begin_state_e;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_BUSY,
    CHECK_RELEASE
  } check_state_e;

  // ===========================================================================
  // Secondary code lengths, snooped from code writes
  // ===========================================================================

  logic [CODE_SETS-1:0][SEC_LEN_W-1:0] secondary_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      secondary_length <= '0;
    end else if (code_valid && code_ready && code_word == 9'(LENGTH_WORD)) begin
      secondary_length[code_set] <= code_length;
    end
  end

  // ===========================================================================
  // Per-context job engines
  // ===========================================================================

  logic        [  CTX-1:0]                 job_begin;
  logic        [  CTX-1:0]                 job_start_done;
  logic        [  CTX-1:0]                 job_ready;
  sbk_desc_t   [  CTX-1:0]                 job_desc;
  logic        [  CTX-1:0][     JOB_W-1:0] job_number;
  logic        [  CTX-1:0]                 job_issue_noise;
  logic        [  CTX-1:0][     BIN_W-1:0] job_issue_bin;
  logic        [  CTX-1:0][SLOT_SEQ_W-1:0] job_issue_seq;
  logic        [  CTX-1:0][     NCO_W-1:0] job_issue_carrier;
  logic        [  CTX-1:0][    RATE_W-1:0] job_issue_rate;
  logic        [  CTX-1:0]                 job_issue_safe;
  logic        [  CTX-1:0]                 job_issue_last;
  logic        [  CTX-1:0]                 job_issue;
  logic        [  CTX-1:0]                 job_offer_pending;
  logic        [  CTX-1:0]                 job_offer_taken;
  logic        [  CTX-1:0]                 job_preempt;
  logic        [  CTX-1:0]                 job_outcome;
  logic        [  CTX-1:0]                 job_error;
  logic        [  CTX-1:0]                 job_abort;
  logic        [  CTX-1:0]                 job_kill_req;
  logic        [  CTX-1:0]                 job_kill_whole;
  logic        [  CTX-1:0][     BIN_W-1:0] job_kill_bin;
  logic        [  CTX-1:0]                 job_kill_cut;
  logic        [  CTX-1:0][SLOT_SEQ_W-1:0] job_kill_seq;
  logic        [  CTX-1:0]                 job_kill_grant;
  logic        [  CTX-1:0]                 job_end_req;
  sbk_status_e [  CTX-1:0]                 job_end_status;
  logic        [  CTX-1:0][     BIN_W-1:0] job_end_fail_bin;
  logic        [  CTX-1:0]                 job_end_grant;
  logic        [  CTX-1:0]                 job_idle;
  logic        [  CTX-1:0]                 job_steady;
  logic        [  CTX-1:0]                 job_more;

  sbk_desc_t                               ram_desc;
  logic        [JOB_W-1:0]                 begin_job;
  logic                                    tick;
  logic                                    accept;

  for (genvar c = 0; c < CTX; c++) begin : g_job
    sbk_sched_job u_job (
        .clk            (clk),
        .rst_n          (rst_n),
        .begin_valid    (job_begin[c]),
        .begin_job      (begin_job),
        .begin_desc     (ram_desc),
        .start_done     (job_start_done[c]),
        .ready          (job_ready[c]),
        .desc           (job_desc[c]),
        .job            (job_number[c]),
        .issue_noise    (job_issue_noise[c]),
        .issue_bin      (job_issue_bin[c]),
        .issue_seq      (job_issue_seq[c]),
        .issue_carrier  (job_issue_carrier[c]),
        .issue_rate     (job_issue_rate[c]),
        .issue_safe     (job_issue_safe[c]),
        .issue_last     (job_issue_last[c]),
        .issue          (job_issue[c]),
        .offer_pending  (job_offer_pending[c]),
        .offer_taken    (job_offer_taken[c]),
        .preempt        (job_preempt[c]),
        .preempt_bin    (slots.cmd.tag.bin),
        .preempt_carrier(slots.cmd.carrier),
        .preempt_rate   (slots.cmd.rate),
        .preempt_safe   (slots.cmd.safe),
        .outcome_valid  (job_outcome[c]),
        .outcome_tag    (jobs.bin_tag),
        .outcome_commit (jobs.bin_commit),
        .error_valid    (job_error[c]),
        .error_tag      (error.tag),
        .abort          (job_abort[c]),
        .tick           (tick),
        .timeout        (contexts.cfg[c].timeout),
        .kill_req       (job_kill_req[c]),
        .kill_whole     (job_kill_whole[c]),
        .kill_bin       (job_kill_bin[c]),
        .kill_cut       (job_kill_cut[c]),
        .kill_seq       (job_kill_seq[c]),
        .kill_grant     (job_kill_grant[c]),
        .end_req        (job_end_req[c]),
        .end_status     (job_end_status[c]),
        .end_fail_bin   (job_end_fail_bin[c]),
        .end_grant      (job_end_grant[c]),
        .idle           (job_idle[c]),
        .steady         (job_steady[c]),
        .more           (job_more[c])
    );

    assign job_offer_pending[c] = slots.valid && slots.cmd.tag.ctx == CTX_W'(c);
    assign job_offer_taken[c]   = accept && slots.cmd.tag.ctx == CTX_W'(c);
    assign job_outcome[c]       = jobs.bin_valid && jobs.bin_tag.ctx == CTX_W'(c);
    assign job_error[c]         = error.valid && error.tag.ctx == CTX_W'(c);
  end

  // ===========================================================================
  // Submission
  // ===========================================================================

  check_state_e                                                 check_state;
  logic                                                         check_start;
  logic                                                         check_finish;
  sbk_submit_e                                                  check_status;
  sbk_desc_t                                                    check_desc;
  logic         [    CTX_W-1:0]                                 check_ctx;
  logic         [CODE_SETS-1:0]                                 check_sets;
  logic         [          1:0]                                 check_slots;
  logic                                                         queue_full;
  sbk_submit_e                                                  answer;

  logic         [      CTX-1:0][    COUNT_W-1:0]                queue_count;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_head;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_tail;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_next;
  logic         [      CTX-1:0][    COUNT_W-1:0]                queue_waiting;
  logic         [      CTX-1:0][    COUNT_W-1:0]                flush_count;
  logic         [      CTX-1:0][      JOB_W-1:0]                job_next;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][    JOB_W-1:0] entry_job;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][CODE_SETS-1:0] entry_sets;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][          1:0] entry_slots;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0]                entry_used;

  logic                                                         allocate;
  logic         [  ENTRY_W-1:0]                                 allocate_entry;

  assign check_start = check_state == CHECK_IDLE && submit.valid;

  sbk_sched_check #(
      .RECEIVER (RECEIVER),
      .DESC_USED(DESC_USED)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (check_start),
      .ctx             (submit.ctx),
      .words           (submit.words[DESC_USED-1:0]),
      .cfg             (contexts.cfg),
      .secondary_length(secondary_length),
      .slot_state      (slot_state),
      .slot_owner      (slot_owner),
      .slot_joined     (slot_joined),
      .finish          (check_finish),
      .status          (check_status),
      .desc            (check_desc),
      .named_sets      (check_sets),
      .named_slots     (check_slots)
  );

  // Descriptor words 12 to 15 are reserved
  logic unused_words;
  assign unused_words = ^submit.words[DESC_WORDS-1:DESC_USED];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_state <= CHECK_IDLE;
      check_ctx   <= '0;
    end else begin
      case (check_state)
        CHECK_IDLE: begin
          if (submit.valid) begin
            check_state <= CHECK_BUSY;
            check_ctx   <= submit.ctx;
          end
        end
        CHECK_BUSY: begin
          if (check_finish) check_state <= CHECK_RELEASE;
        end
        default: begin
          if (!submit.valid) check_state <= CHECK_IDLE;
        end
      endcase
    end
  end

  // The context's count and tail are sampled a cycle ahead while the check
  // runs. Only this unit allocates, so the count can only have fallen since.
  always_ff @(posedge clk) begin
    queue_full     <= queue_count[check_ctx] == COUNT_W'(QUEUE_DEPTH);
    allocate_entry <= queue_tail[check_ctx];
  end

  assign answer   = queue_full ? SUBMIT_QUEUE_FULL : check_status;
  assign allocate = check_finish && answer == SUBMIT_ACCEPTED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit.done   <= 1'b0;
      submit.status <= SUBMIT_ACCEPTED;
      submit.job    <= '0;
    end else begin
      submit.done <= check_finish;
      if (check_finish) begin
        submit.status <= answer;
        submit.job    <= job_next[check_ctx];
      end
    end
  end

  // ===========================================================================
  // Job begin
  // ===========================================================================

  begin_state_e              begin_state;
  logic         [ CTX_W-1:0] begin_ctx;
  logic         [   CTX-1:0] end_waiting;
  logic         [   CTX-1:0] begin_candidate;
  logic         [   CTX-1:0] beginning;
  logic                      begin_pick_valid;
  logic         [ CTX_W-1:0] begin_pick;
  logic         [   CTX-1:0] flush_req;
  logic         [   CTX-1:0] flush_grant;
  logic                      abort_fire;
  logic                      ram_read;
  logic         [ADDR_W-1:0] ram_read_addr;

  // A context begins its next job once the last one has ended. Priority
  // contexts begin first.
  // The engine is idle once its end is in the end port, but the peak unit
  // builds the record from the context's state only when it takes the end,
  // which can wait behind another context's record, and a job start clears
  // that state. So no job of a context begins while its end waits there.
  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      end_waiting[c]     = jobs.end_valid && jobs.end_tag.ctx == CTX_W'(c);
      begin_candidate[c] = job_idle[c] && !end_waiting[c] && queue_waiting[c] != '0 &&
                           flush_count[c] == '0 &&
                           !(contexts.abort_valid && contexts.abort_ctx == CTX_W'(c));
    end
    begin_pick_valid = 1'b0;
    begin_pick       = '0;
    for (int c = CTX - 1; c >= 0; c--) begin
      if (begin_candidate[c] && !contexts.cfg[c].high_priority) begin
        begin_pick_valid = 1'b1;
        begin_pick       = CTX_W'(c);
      end
    end
    for (int c = CTX - 1; c >= 0; c--) begin
      if (begin_candidate[c] && contexts.cfg[c].high_priority) begin
        begin_pick_valid = 1'b1;
        begin_pick       = CTX_W'(c);
      end
    end
  end

  assign ram_read      = begin_state == BEGIN_READ;
  assign ram_read_addr = {begin_ctx, queue_next[begin_ctx]};

  // A job read from the queue is still the context's work until it starts.
  // That context is also held one-hot in beginning, because the turn and
  // abort logic read it late in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begin_state <= BEGIN_IDLE;
      begin_ctx   <= '0;
      begin_job   <= '0;
      beginning   <= '0;
    end else begin
      case (begin_state)
        BEGIN_IDLE: begin
          if (begin_pick_valid) begin
            begin_state <= BEGIN_READ;
            begin_ctx   <= begin_pick;
            beginning   <= CTX'(1) << begin_pick;
          end
        end
        BEGIN_READ: begin
          begin_state <= BEGIN_WAIT;
          begin_job   <= entry_job[begin_ctx][queue_next[begin_ctx]];
        end
        BEGIN_WAIT: begin_state <= BEGIN_LOAD;
        BEGIN_LOAD: begin_state <= BEGIN_START;
        BEGIN_START: begin
          if (jobs.start_ready) begin
            begin_state <= BEGIN_IDLE;
            beginning   <= '0;
          end
        end
        default: begin
          begin_state <= BEGIN_IDLE;
          beginning   <= '0;
        end
      endcase
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      job_begin[c]      = begin_state == BEGIN_LOAD && begin_ctx == CTX_W'(c);
      job_start_done[c] = begin_state == BEGIN_START && begin_ctx == CTX_W'(c) && jobs.start_ready;
    end
    jobs.start_valid     = begin_state == BEGIN_START;
    jobs.start_tag       = '0;
    jobs.start_tag.ctx   = begin_ctx;
    jobs.start_tag.job   = job_number[begin_ctx];
    jobs.start_tag.seq   = job_issue_seq[begin_ctx];
    jobs.start_threshold = job_desc[begin_ctx].threshold;
  end

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic [CTX-1:0] entry_free;
  logic [CTX-1:0] entry_begin;
  logic [CTX-1:0] entry_allocate;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      entry_free[c]     = jobs.done_valid && jobs.done_ctx == CTX_W'(c);
      entry_begin[c]    = ram_read && begin_ctx == CTX_W'(c);
      entry_allocate[c] = allocate && check_ctx == CTX_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count   <= '0;
      queue_head    <= '0;
      queue_tail    <= '0;
      queue_next    <= '0;
      queue_waiting <= '0;
      flush_count   <= '0;
      job_next      <= '0;
      entry_job     <= '0;
      entry_sets    <= '0;
      entry_slots   <= '0;
      entry_used    <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (entry_free[c]) begin
          entry_used[c][queue_head[c]] <= 1'b0;
          queue_head[c] <= queue_head[c] + ENTRY_W'(1);
        end

        if (entry_allocate[c]) begin
          entry_used[c][allocate_entry] <= 1'b1;
          entry_job[c][allocate_entry] <= job_next[c];
          entry_sets[c][allocate_entry] <= check_sets;
          entry_slots[c][allocate_entry] <= check_slots;
          job_next[c] <= job_next[c] + JOB_W'(1);
          queue_tail[c] <= queue_tail[c] + ENTRY_W'(1);
        end

        queue_count[c] <= queue_count[c] + COUNT_W'(entry_allocate[c]) - COUNT_W'(entry_free[c]);
        queue_waiting[c] <= queue_waiting[c] + COUNT_W'(entry_allocate[c]) -
                            COUNT_W'(entry_begin[c]) - COUNT_W'(flush_grant[c]);
        if (entry_begin[c] || flush_grant[c]) queue_next[c] <= queue_next[c] + ENTRY_W'(1);

        // An abort flushes the entries waiting at that moment, and later
        // submissions stay queued.
        if (abort_fire && contexts.abort_ctx == CTX_W'(c)) begin
          flush_count[c] <= queue_waiting[c] - COUNT_W'(flush_grant[c]);
        end else if (flush_grant[c]) begin
          flush_count[c] <= flush_count[c] - COUNT_W'(1);
        end
      end
    end
  end

  sbk_ram_tp #(
      .WIDTH(DESC_W),
      .DEPTH(CTX * QUEUE_DEPTH)
  ) u_queue_ram (
      .clk    (clk),
      .wr_en  (allocate),
      .wr_addr({check_ctx, allocate_entry}),
      .wr_data(check_desc),
      .rd_en  (ram_read),
      .rd_addr(ram_read_addr),
      .rd_data(ram_desc)
  );

  // ===========================================================================
  // Status toward the registers
  // ===========================================================================

  always_comb begin
    submit.code_busy = '0;
    submit.slot_busy = '0;
    for (int c = 0; c < CTX; c++) begin
      submit.queued[c] = queue_count[c];
      submit.active[c] = !job_idle[c];
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (entry_used[c][e]) begin
          submit.code_busy |= entry_sets[c][e];
          submit.slot_busy |= entry_slots[c][e];
        end
      end
    end
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  logic [  CTX-1:0]               eligible;
  logic [  CTX-1:0]               priority_ctx;
  logic [  CTX-1:0][WEIGHT_W-1:0] weight;
  logic [  CTX-1:0][CREDIT_W-1:0] credits;
  logic [  CTX-1:0]               early;
  logic [  CTX-1:0]               advance;
  logic [CTX_W-1:0]               turn;
  logic [CTX_W-1:0]               priority_last;
  logic                           priority_valid;
  logic [CTX_W-1:0]               priority_pick;
  logic [  CTX-1:0]               priority_waiting;
  logic [  CTX-1:0]               unserved;
  logic [  CTX-1:0][     CTX-1:0] unserved_older;
  logic [  CTX-1:0]               unserved_oldest;
  logic [  CTX-1:0]               unserved_first;
  logic                           priority_hold;
  logic                           keep_turn;
  logic                           hold_turn;
  logic                           advancing;
  logic                           advance_valid;
  logic [CTX_W-1:0]               advance_pick;
  logic                           next_valid;
  logic [CTX_W-1:0]               next_turn;
  logic [CTX_W:0]                 next_offset;
  logic [  CTX-1:0]               passed;
  logic                           settle;
  logic                           pick_valid;
  logic [CTX_W-1:0]               pick;

  // Priority jobs that have started and wait for their first slot, and
  // which of them started first. The oldest is registered, so it is a cycle
  // late, and an engine that has just issued is not ready in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unserved       <= '0;
      unserved_older <= '0;
      unserved_first <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (job_start_done[c]) begin
          unserved[c] <= 1'b1;
          for (int d = 0; d < CTX; d++) begin
            unserved_older[d][c] <= unserved[d] && !job_issue[d] && !job_idle[d];
            unserved_older[c][d] <= 1'b0;
          end
        end else if (job_issue[c] || job_idle[c]) begin
          unserved[c] <= 1'b0;
        end
      end
      unserved_first <= unserved_oldest;
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      unserved_oldest[c] = unserved[c] && priority_ctx[c];
      for (int d = 0; d < CTX; d++) begin
        if (unserved[d] && priority_ctx[d] && job_more[d] && !contexts.held[d] && contexts.ring_room[d] &&
            unserved_older[d][c])
          unserved_oldest[c] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      eligible[c]     = job_ready[c] && !contexts.held[c] && contexts.ring_room[c];
      priority_ctx[c] = contexts.cfg[c].high_priority;
      weight[c]       = contexts.cfg[c].weight == '0 ? WEIGHT_W'(1) : contexts.cfg[c].weight;
      advance[c]      = eligible[c] && !priority_ctx[c] && weight[c] == WEIGHT_W'(1) &&
                        !job_issue_last[c];
    end

    // Priority contexts in turn, except that the oldest priority job still
    // waiting for its first slot goes first
    priority_valid = 1'b0;
    priority_pick  = '0;
    for (int offset = CTX; offset >= 1; offset--) begin
      if (eligible[priority_last+CTX_W'(offset)] && priority_ctx[priority_last+CTX_W'(offset)]) begin
        priority_valid = 1'b1;
        priority_pick  = priority_last + CTX_W'(offset);
      end
    end
    for (int c = 0; c < CTX; c++) begin
      if (unserved_first[c] && eligible[c] && priority_ctx[c]) begin
        priority_valid = 1'b1;
        priority_pick  = CTX_W'(c);
      end
    end

    // A priority context whose next slot is not ready yet, because its job
    // is being read from the queue or waits behind its last job's commits
    // and end, holds the boundary. Another context's slot taken now would
    // delay the priority job by a whole slot.
    for (int c = 0; c < CTX; c++) begin
      priority_waiting[c] = priority_ctx[c] && !eligible[c] && !contexts.held[c] &&
                            contexts.ring_room[c] &&
                            (job_more[c] || beginning[c] || queue_waiting[c] != flush_count[c]);
    end
    priority_hold = !priority_valid && priority_waiting != '0;

    // deficit round robin among the others
    keep_turn = eligible[turn] && credits[turn] != '0;

    // A context with credits whose next slot is not ready yet, while its
    // bins drain or its next job begins, keeps the turn. Moving on would
    // hand it a double turn later.
    hold_turn = !eligible[turn] && credits[turn] != '0 && !contexts.held[turn] &&
                contexts.ring_room[turn] &&
                (job_more[turn] || beginning[turn] || queue_waiting[turn] != flush_count[turn]);

    // While it holds, the next weight-1 context in order with a slot ready
    // takes its next turn early, one at a time. Only a whole turn moves,
    // because a turn cut short would cost another context switch. The last
    // slot of a job does not move, so that its context is ready again when
    // its turn comes round.
    advance_valid = 1'b0;
    advance_pick  = '0;
    for (int offset = CTX - 1; offset >= 1; offset--) begin
      if (advance[turn+CTX_W'(offset)]) begin
        advance_valid = early == '0;
        advance_pick  = turn + CTX_W'(offset);
      end
    end

    // the turn passes over a context that took it early
    next_valid  = 1'b0;
    next_turn   = '0;
    next_offset = '0;
    for (int offset = CTX; offset >= 1; offset--) begin
      if (eligible[turn+CTX_W'(offset)] && !early[turn+CTX_W'(offset)]) begin
        next_valid  = 1'b1;
        next_turn   = turn + CTX_W'(offset);
        next_offset = (CTX_W + 1)'(offset);
      end
    end
    // The distance must stay CTX_W bits wide inside the concatenation. A wider
    // cast or context would carry the subtraction's borrow into the compare.
    for (int c = 0; c < CTX; c++) passed[c] = {1'b0, CTX_W'(c) - turn - CTX_W'(1)} < next_offset;

    advancing  = !priority_valid && !keep_turn && hold_turn;
    settle     = !priority_valid && !priority_hold && !keep_turn && !hold_turn && !next_valid &&
                 (eligible & early) != '0;
    pick_valid = priority_valid ||
                 (!priority_hold && (keep_turn || (hold_turn ? advance_valid : next_valid)));
    if (priority_valid) pick = priority_pick;
    else if (keep_turn) pick = turn;
    else if (hold_turn) pick = advance_pick;
    else pick = next_turn;
  end

  // ===========================================================================
  // Slot commands
  // ===========================================================================

  sbk_tag_t      last_tag;
  logic          last_valid;
  logic          continuation;
  logic          offer_open;
  logic          load;
  logic          preempt_fire;
  logic          preempt_done;
  // The bin steps and the snapshot length stay in the engines
  /* verilator lint_off UNUSEDSIGNAL */
  sbk_desc_t     pick_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  sbk_slot_cmd_t command;

  // The sequencer takes a bin of the job it runs as soon as the running
  // bin's forward frames are issued, and any other slot only when it is
  // empty. A command is offered only when it can be taken that way, so the
  // choice is made at the slot boundary.
  assign pick_desc = job_desc[pick];
  assign continuation = !job_issue_noise[pick] && last_valid && last_tag.ctx == pick &&
                        last_tag.job == job_number[pick];
  assign offer_open = continuation ? !slots.waiting : !slots.busy && !slots.waiting;
  assign load = !slots.valid && pick_valid && offer_open;
  assign accept = slots.valid && slots.ready;

  always_comb begin
    command           = '0;
    command.tag.ctx   = pick;
    command.tag.job   = job_number[pick];
    command.tag.bin   = job_issue_noise[pick] ? '0 : job_issue_bin[pick];
    command.tag.noise = job_issue_noise[pick];
    command.tag.seq   = job_issue_seq[pick];
    command.safe      = job_issue_safe[pick];
    command.new_job   = !job_issue_noise[pick] && !continuation;
    command.mode      = pick_desc.mode;
    command.channel   = pick_desc.channel;
    command.k         = pick_desc.k;
    command.blocks    = pick_desc.blocks;
    command.both      = pick_desc.both;
    command.log2_w    = pick_desc.log2_w;
    command.w0        = pick_desc.w0;
    command.data_set  = pick_desc.data_set;
    command.pilot_set = pick_desc.pilot_set;
    command.noise_set = pick_desc.noise_set;
    command.carrier   = job_issue_carrier[pick];
    command.rate      = job_issue_rate[pick];
    command.start     = pick_desc.start;
    command.source    = pick_desc.source;
    command.base      = pick_desc.base;
    command.threshold = pick_desc.threshold;
    command.last_bin  = job_issue_last[pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots.valid <= 1'b0;
      slots.cmd   <= '0;
    end else if (load) begin
      slots.valid <= 1'b1;
      slots.cmd   <= command;
    end else if (slots.ready) begin
      slots.valid <= 1'b0;
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) job_issue[c] = load && pick == CTX_W'(c);
  end

  // The code-spectrum store holds the replicas of the last job taken,
  // unless a kill cut that slot short or it was a noise pass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tag   <= '0;
      last_valid <= 1'b0;
    end else if (accept) begin
      last_tag   <= slots.cmd.tag;
      last_valid <= !slots.cmd.tag.noise;
    end else if (kill.valid && kill.tag.ctx == last_tag.ctx && kill.tag.job == last_tag.job &&
                 (kill.whole_job || last_tag.bin >= kill.tag.bin)) begin
      last_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Preemption
  // ===========================================================================

  // A priority job waiting behind a speculative bin of another context
  // kills that bin, also when that context has priority. The bin runs again
  // on its context's next turn. This also holds while the priority job is
  // still being begun.
  // The priority job is seen a cycle late here, which keeps the engines'
  // ready logic out of their kill logic.
  logic [CTX-1:0] priority_seen;
  logic [CTX-1:0] speculative_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) priority_seen <= '0;
    else priority_seen <= (eligible & priority_ctx) | priority_waiting;
  end

  assign speculative_ctx = CTX'(1) << last_tag.ctx;
  assign preempt_fire = slots.waiting && !slots.valid && !preempt_done &&
                        (priority_seen & ~speculative_ctx) != '0 && !last_tag.noise &&
                        job_steady[last_tag.ctx] && last_tag.job == job_number[last_tag.ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) preempt_done <= 1'b0;
    else if (preempt_fire) preempt_done <= 1'b1;
    else if (!slots.waiting) preempt_done <= 1'b0;
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) job_preempt[c] = preempt_fire && last_tag.ctx == CTX_W'(c);
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic [CTX-1:0]               has_work;
  logic                         new_turn;
  logic [CTX-1:0][CREDIT_W-1:0] turn_spent;
  logic [CTX-1:0][CREDIT_W-1:0] kept_spent;

  // A new turn grants exactly the weight, and credits left from a turn
  // lapse when the turn moves on. Carrying them would let a context that was
  // skipped take a double turn later. Both outcomes of a slot are formed a
  // cycle ahead, which holds because two slot decisions are never in
  // adjacent cycles.
  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      has_work[c] = !job_idle[c] || beginning[c] || queue_waiting[c] != '0;
    end
    new_turn = load && !priority_valid && !keep_turn && !hold_turn;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      turn_spent[c] <= CREDIT_W'(weight[c]) - CREDIT_W'(1);
      kept_spent[c] <= credits[c] - CREDIT_W'(1);
    end
  end

  // A turn taken early leaves the turn and its credits with the holder, and
  // is given up when the turn next passes that context, or when nothing else
  // is eligible. A bin killed for a priority job gives its credit back. The
  // turn stays with its context, because priority slots do not move it. An
  // early turn's bin always enters an empty sequencer, so it is never the
  // speculative bin that such a kill hits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits       <= '0;
      early         <= '0;
      turn          <= CTX_W'(CTX - 1);
      priority_last <= CTX_W'(CTX - 1);
    end else begin
      if (load && priority_valid) priority_last <= pick;
      if (new_turn) turn <= pick;
      for (int c = 0; c < CTX; c++) begin
        if (!has_work[c]) begin
          credits[c] <= '0;
        end else if (load && !priority_valid && !advancing && pick == CTX_W'(c)) begin
          credits[c] <= keep_turn ? kept_spent[c] : turn_spent[c];
        end else if (new_turn && turn == CTX_W'(c)) begin
          credits[c] <= '0;
        end else if (job_preempt[c] && !priority_ctx[c] && credits[c] < CREDIT_W'(weight[c])) begin
          credits[c] <= credits[c] + CREDIT_W'(1);
        end

        if (!has_work[c] || settle || (new_turn && passed[c])) begin
          early[c] <= 1'b0;
        end else if (load && advancing && pick == CTX_W'(c)) begin
          early[c] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Kills
  // ===========================================================================

  logic             kill_any;
  logic [CTX_W-1:0] kill_pick;

  always_comb begin
    kill_any  = 1'b0;
    kill_pick = '0;
    for (int c = CTX - 1; c >= 0; c--) begin
      if (job_kill_req[c]) begin
        kill_any  = 1'b1;
        kill_pick = CTX_W'(c);
      end
    end
    for (int c = 0; c < CTX; c++) job_kill_grant[c] = kill_any && kill_pick == CTX_W'(c);
  end

  // The cut ends at the last number stamped, because the engine issues
  // nothing while its kill is pending. A kill without a cut names an empty
  // range.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill.valid     <= 1'b0;
      kill.tag       <= '0;
      kill.whole_job <= 1'b0;
      kill.last_seq  <= '0;
    end else begin
      kill.valid <= kill_any;
      kill.tag.ctx <= kill_pick;
      kill.tag.job <= job_number[kill_pick];
      kill.tag.bin <= job_kill_bin[kill_pick];
      kill.tag.noise <= 1'b0;
      kill.tag.seq <= job_kill_seq[kill_pick];
      kill.whole_job <= job_kill_whole[kill_pick];
      kill.last_seq  <= job_kill_cut[kill_pick] ? job_issue_seq[kill_pick] - SLOT_SEQ_W'(1)
                                                : job_kill_seq[kill_pick] - SLOT_SEQ_W'(1);
    end
  end

  // ===========================================================================
  // Job ends and flushed entries
  // ===========================================================================

  logic [  CTX-1:0] record_pending;
  logic [  CTX-1:0] end_candidate;
  logic             end_any;
  logic [CTX_W-1:0] end_pick;
  logic             end_load;

  // One record per context is in flight at a time, so the ring room seen
  // here already counts it.
  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      flush_req[c] = flush_count[c] != '0 && job_idle[c] && !beginning[c];
      end_candidate[c] = (job_end_req[c] || flush_req[c]) && contexts.ring_room[c] &&
                         !record_pending[c];
    end
    end_any  = 1'b0;
    end_pick = '0;
    for (int c = CTX - 1; c >= 0; c--) begin
      if (end_candidate[c]) begin
        end_any  = 1'b1;
        end_pick = CTX_W'(c);
      end
    end
    end_load = end_any && !jobs.end_valid;
    for (int c = 0; c < CTX; c++) begin
      job_end_grant[c] = end_load && end_pick == CTX_W'(c) && job_end_req[c];
      flush_grant[c]   = end_load && end_pick == CTX_W'(c) && !job_end_req[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.end_valid    <= 1'b0;
      jobs.end_tag      <= '0;
      jobs.end_status   <= STATUS_OK;
      jobs.end_fail_bin <= '0;
      record_pending    <= '0;
    end else begin
      if (end_load) begin
        jobs.end_valid   <= 1'b1;
        jobs.end_tag     <= '0;
        jobs.end_tag.ctx <= end_pick;
        if (job_end_req[end_pick]) begin
          jobs.end_tag.job  <= job_number[end_pick];
          jobs.end_status   <= job_end_status[end_pick];
          jobs.end_fail_bin <= job_end_fail_bin[end_pick];
        end else begin
          jobs.end_tag.job  <= entry_job[end_pick][queue_next[end_pick]];
          jobs.end_status   <= STATUS_FLUSHED;
          jobs.end_fail_bin <= '0;
        end
      end else if (jobs.end_ready) begin
        jobs.end_valid <= 1'b0;
      end
      for (int c = 0; c < CTX; c++) begin
        if (end_load && end_pick == CTX_W'(c)) record_pending[c] <= 1'b1;
        else if (entry_free[c]) record_pending[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Abort and timeout
  // ===========================================================================

  logic [TICK_W-1:0] tick_count;

  // An abort waits while its context's job is being read from the queue
  assign contexts.abort_ready = rst_n && !beginning[contexts.abort_ctx];
  assign abort_fire = contexts.abort_valid && contexts.abort_ready;

  always_comb begin
    for (int c = 0; c < CTX; c++) job_abort[c] = abort_fire && contexts.abort_ctx == CTX_W'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) tick_count <= '0;
    else tick_count <= tick_count + TICK_W'(1);
  end

  assign tick = tick_count == '1;

  // ===========================================================================
  // Slot counters
  // ===========================================================================

  assign contexts.slot_valid = accept;
  assign contexts.slot_ctx = slots.cmd.tag.ctx;

endmodule
