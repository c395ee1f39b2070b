// =============================================================================
// sbk_sched.sv : descriptor queues, job serving, retries and kills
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

  typedef enum logic [3:0] {
    SERVE_IDLE,
    SERVE_READ,
    SERVE_WAIT,
    SERVE_LOAD,
    SERVE_START,
    SERVE_RUN,
    SERVE_DRAIN,
    SERVE_CUT,
    SERVE_ABORT,
    SERVE_END
  } serve_state_e;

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
  // Queue bookkeeping
  // ===========================================================================

  logic         [      CTX-1:0][    COUNT_W-1:0]                queue_count;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_head;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_tail;
  logic         [      CTX-1:0][    ENTRY_W-1:0]                queue_next;
  logic         [      CTX-1:0][    COUNT_W-1:0]                queue_waiting;
  logic         [      CTX-1:0][      JOB_W-1:0]                job_next;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][    JOB_W-1:0] entry_job;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][CODE_SETS-1:0] entry_sets;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0][          1:0] entry_slots;
  logic         [      CTX-1:0][QUEUE_DEPTH-1:0]                entry_used;

  logic                                                         allocate;
  logic         [    CTX_W-1:0]                                 allocate_ctx;
  logic         [  ENTRY_W-1:0]                                 allocate_entry;
  logic                                                         job_begin;
  logic         [    CTX_W-1:0]                                 active_ctx;
  logic         [      CTX-1:0]                                 pending;
  logic                                                         pick_valid;
  logic         [    CTX_W-1:0]                                 pick_ctx;
  logic         [    CTX_W-1:0]                                 last_ctx;

  // ===========================================================================
  // Submission
  // ===========================================================================

  check_state_e                                                 check_state;
  logic                                                         check_start;
  logic                                                         check_finish;
  sbk_submit_e                                                  check_status;
  sbk_desc_t                                                    check_desc;
  logic         [    CTX_W-1:0]                                 check_ctx;
  logic                                                         queue_full;
  sbk_submit_e                                                  answer;
  logic         [CODE_SETS-1:0]                                 named_sets;
  logic         [          1:0]                                 named_slots;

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
      .secondary_length(secondary_length),
      .slot_state      (slot_state),
      .slot_owner      (slot_owner),
      .slot_joined     (slot_joined),
      .finish          (check_finish),
      .status          (check_status),
      .desc            (check_desc)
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

  assign queue_full     = queue_count[check_ctx] == COUNT_W'(QUEUE_DEPTH);
  assign answer         = queue_full ? SUBMIT_QUEUE_FULL : check_status;

  assign allocate       = check_finish && answer == SUBMIT_ACCEPTED;
  assign allocate_ctx   = check_ctx;
  assign allocate_entry = queue_tail[check_ctx];

  always_comb begin
    named_sets = '0;
    named_sets[check_desc.pilot_set] = 1'b1;
    named_sets[check_desc.noise_set] = 1'b1;
    if (check_desc.mode == MODE_DUAL) named_sets[check_desc.data_set] = 1'b1;
    named_slots = '0;
    if (RECEIVER) begin
      case (check_desc.source)
        SOURCE_SLOT0:  named_slots = 2'b01;
        SOURCE_SLOT1:  named_slots = 2'b10;
        SOURCE_JOINED: named_slots = 2'b11;
        default:       named_slots = 2'b00;
      endcase
    end
  end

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
  // Queues
  // ===========================================================================

  logic [CTX-1:0] entry_free;
  logic [CTX-1:0] entry_begin;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      entry_free[c]  = jobs.done_valid && jobs.done_ctx == CTX_W'(c);
      entry_begin[c] = job_begin && active_ctx == CTX_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count   <= '0;
      queue_head    <= '0;
      queue_tail    <= '0;
      queue_next    <= '0;
      queue_waiting <= '0;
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

        if (allocate && allocate_ctx == CTX_W'(c)) begin
          entry_used[c][allocate_entry] <= 1'b1;
          entry_job[c][allocate_entry] <= job_next[c];
          entry_sets[c][allocate_entry] <= named_sets;
          entry_slots[c][allocate_entry] <= named_slots;
          job_next[c] <= job_next[c] + JOB_W'(1);
        end

        queue_count[c] <= queue_count[c] + COUNT_W'(allocate && allocate_ctx == CTX_W'(c)) -
                          COUNT_W'(entry_free[c]);
        queue_waiting[c] <= queue_waiting[c] + COUNT_W'(allocate && allocate_ctx == CTX_W'(c)) -
                            COUNT_W'(entry_begin[c]);
        if (allocate && allocate_ctx == CTX_W'(c)) queue_tail[c] <= queue_tail[c] + ENTRY_W'(1);
        if (entry_begin[c]) queue_next[c] <= queue_next[c] + ENTRY_W'(1);
      end
    end
  end

  sbk_desc_t              ram_desc;
  logic                   ram_read;
  logic      [ADDR_W-1:0] ram_read_addr;

  sbk_ram_tp #(
      .WIDTH(DESC_W),
      .DEPTH(CTX * QUEUE_DEPTH)
  ) u_queue_ram (
      .clk    (clk),
      .wr_en  (allocate),
      .wr_addr({allocate_ctx, allocate_entry}),
      .wr_data(check_desc),
      .rd_en  (ram_read),
      .rd_addr(ram_read_addr),
      .rd_data(ram_desc)
  );

  // ===========================================================================
  // Status toward the registers
  // ===========================================================================

  logic running;

  always_comb begin
    submit.code_busy = '0;
    submit.slot_busy = '0;
    for (int c = 0; c < CTX; c++) begin
      submit.queued[c] = queue_count[c];
      submit.active[c] = running && active_ctx == CTX_W'(c);
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (entry_used[c][e]) begin
          submit.code_busy |= entry_sets[c][e];
          submit.slot_busy |= entry_slots[c][e];
        end
      end
    end
  end

  // ===========================================================================
  // Context selection
  // ===========================================================================


  always_comb begin
    for (int c = 0; c < CTX; c++) pending[c] = queue_waiting[c] != '0;
    pick_valid = 1'b0;
    pick_ctx   = '0;
    for (int offset = CTX; offset >= 1; offset--) begin
      if (pending[last_ctx+CTX_W'(offset)]) begin
        pick_valid = 1'b1;
        pick_ctx   = last_ctx + CTX_W'(offset);
      end
    end
  end

  assign ram_read_addr = {active_ctx, queue_next[active_ctx]};

  // ===========================================================================
  // Job serving
  // ===========================================================================

  serve_state_e              state;

  // The snapshot length is only needed by the submission checks
  /* verilator lint_off UNUSEDSIGNAL */
  sbk_desc_t                 desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ JOB_W-1:0] active_job;

  logic                      issue_noise;
  logic         [ BIN_W-1:0] issue_bin;
  logic         [ NCO_W-1:0] issue_carrier;
  logic         [RATE_W-1:0] issue_rate;
  logic                      issue_safe;
  logic                      issue_new_job;

  logic                      noise_committed;
  logic         [ BIN_W-1:0] commit_bin;
  logic         [ NCO_W-1:0] commit_carrier;
  logic         [RATE_W-1:0] commit_rate;

  logic                      drain_accepted;
  logic                      fail_pending;
  logic                      retry_open;
  logic                      deferred_valid;
  logic         [ BIN_W-1:0] deferred_bin;
  logic                      error_live;
  logic                      error_defer;
  logic                      deferred_fire;
  logic                      error_noise;
  logic         [ BIN_W-1:0] error_bin;
  logic         [ BIN_W-1:0] bin_limit;
  sbk_status_e               end_status;
  logic         [ BIN_W-1:0] end_fail_bin;

  logic                      outcome_hit;
  logic                      error_hit;
  logic                      issue_more;
  logic                      load_command;
  logic                      beyond;
  logic                      kill_request;
  logic                      kill_whole;
  logic         [ BIN_W-1:0] kill_bin;
  logic                      last_commit;

  assign ram_read  = state == SERVE_READ;
  assign job_begin = ram_read;

  // outcome and error matching
  always_comb begin
    outcome_hit = jobs.bin_valid && jobs.bin_tag.ctx == active_ctx &&
                  jobs.bin_tag.job == active_job &&
                  (noise_committed ? (!jobs.bin_tag.noise && jobs.bin_tag.bin == commit_bin)
                                   : jobs.bin_tag.noise);

    // An error counts only on issued work that is neither committed nor
    // killed, and killed bins have not been issued again yet. An outcome in
    // the same cycle wins, because a commit covers the bin and a discard
    // runs the bin and every later one again.
    error_live = state == SERVE_RUN && error.valid && error.tag.ctx == active_ctx &&
                error.tag.job == active_job &&
                !(outcome_hit && (!jobs.bin_commit || error.tag.noise == jobs.bin_tag.noise &&
                                  error.tag.bin == jobs.bin_tag.bin)) &&
                (error.tag.noise ? (!noise_committed && !issue_noise)
                                 : (!issue_noise && error.tag.bin >= commit_bin &&
                                    error.tag.bin < issue_bin &&
                                    (!fail_pending || error.tag.bin < end_fail_bin)));

    // The peak unit lifts a discard's kill at the first result of the rerun,
    // so an error on a later bin waits until the rerun commits. Otherwise the
    // rerun would lift the error's kill as well.
    error_defer = error_live && retry_open && !error.tag.noise &&
                  (!noise_committed || error.tag.bin != commit_bin);
    deferred_fire = deferred_valid && !retry_open && state == SERVE_RUN && !outcome_hit &&
                    !error_live;
    error_hit = (error_live && !error_defer) || deferred_fire;
    error_noise = error_live && error.tag.noise;
    error_bin = (error_live && !error_defer) ? error.tag.bin : deferred_bin;

    // A read error stops the job at its bin once the earlier bins commit
    bin_limit = fail_pending ? end_fail_bin : desc.bin_count;
    last_commit = noise_committed && !fail_pending && commit_bin == desc.bin_count - BIN_W'(1);

    issue_more = issue_noise || issue_bin < bin_limit;
    load_command = state == SERVE_RUN && !outcome_hit && !error_hit && issue_more &&
                   (!slots.valid || slots.ready);

    // work beyond the discarded slot
    if (!noise_committed) beyond = !issue_noise && issue_bin != '0;
    else beyond = issue_bin != commit_bin + BIN_W'(1);
  end

  always_comb begin
    kill_request = 1'b0;
    kill_whole   = 1'b0;
    kill_bin     = '0;
    case (state)
      SERVE_RUN: begin
        if (error_hit) begin
          kill_request = 1'b1;
          kill_whole   = error_noise;
          kill_bin     = error_bin;
        end else if (outcome_hit && !jobs.bin_commit && beyond) begin
          kill_request = 1'b1;
          kill_bin     = noise_committed ? commit_bin + BIN_W'(1) : '0;
        end
      end
      SERVE_DRAIN: begin
        if (!slots.valid && drain_accepted) begin
          kill_request = 1'b1;
          kill_bin     = noise_committed ? commit_bin + BIN_W'(1) : '0;
        end
      end
      SERVE_CUT: begin
        if (!slots.valid && drain_accepted) begin
          kill_request = 1'b1;
          kill_bin     = end_fail_bin;
        end
      end
      SERVE_ABORT: begin
        if (!slots.valid && drain_accepted) begin
          kill_request = 1'b1;
          kill_whole   = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= SERVE_IDLE;
      desc            <= '0;
      active_ctx      <= '0;
      active_job      <= '0;
      last_ctx        <= CTX_W'(CTX - 1);
      running         <= 1'b0;
      issue_noise     <= 1'b0;
      issue_bin       <= '0;
      issue_carrier   <= '0;
      issue_rate      <= '0;
      issue_safe      <= 1'b0;
      issue_new_job   <= 1'b0;
      noise_committed <= 1'b0;
      commit_bin      <= '0;
      commit_carrier  <= '0;
      commit_rate     <= '0;
      drain_accepted  <= 1'b0;
      fail_pending    <= 1'b0;
      retry_open      <= 1'b0;
      deferred_valid  <= 1'b0;
      deferred_bin    <= '0;
      end_status      <= STATUS_OK;
      end_fail_bin    <= '0;
    end else begin
      case (state)
        SERVE_IDLE: begin
          if (pick_valid) begin
            state      <= SERVE_READ;
            active_ctx <= pick_ctx;
            last_ctx   <= pick_ctx;
            running    <= 1'b1;
          end
        end

        SERVE_READ: begin
          state      <= SERVE_WAIT;
          active_job <= entry_job[active_ctx][queue_next[active_ctx]];
        end

        SERVE_WAIT: state <= SERVE_LOAD;

        SERVE_LOAD: begin
          desc  <= ram_desc;
          state <= SERVE_START;
        end

        SERVE_START: begin
          issue_noise     <= 1'b1;
          issue_bin       <= '0;
          issue_carrier   <= desc.f0;
          issue_rate      <= desc.r0;
          issue_safe      <= 1'b0;
          issue_new_job   <= 1'b0;
          noise_committed <= 1'b0;
          commit_bin      <= '0;
          commit_carrier  <= desc.f0;
          commit_rate     <= desc.r0;
          fail_pending    <= 1'b0;
          retry_open      <= 1'b0;
          deferred_valid  <= 1'b0;
          if (jobs.start_ready) state <= SERVE_RUN;
        end

        SERVE_RUN: begin
          if (load_command) begin
            issue_safe <= 1'b0;
            if (issue_noise) begin
              issue_noise   <= 1'b0;
              issue_new_job <= 1'b1;
            end else begin
              issue_new_job <= 1'b0;
              issue_bin     <= issue_bin + BIN_W'(1);
              issue_carrier <= issue_carrier + desc.df;
              issue_rate    <= issue_rate + desc.dr;
            end
          end

          if (outcome_hit) begin
            if (jobs.bin_commit) begin
              if (!noise_committed) begin
                noise_committed <= 1'b1;
              end else if (last_commit) begin
                state        <= SERVE_END;
                end_status   <= STATUS_OK;
                end_fail_bin <= '0;
              end else begin
                commit_bin     <= commit_bin + BIN_W'(1);
                commit_carrier <= commit_carrier + desc.df;
                commit_rate    <= commit_rate + desc.dr;
              end
            end else begin
              state          <= SERVE_DRAIN;
              drain_accepted <= 1'b0;
            end
          end else if (fail_pending && noise_committed && commit_bin == end_fail_bin &&
                       !slots.valid) begin
            state <= SERVE_END;
          end

          if (outcome_hit && jobs.bin_commit) retry_open <= 1'b0;
          if (outcome_hit && !jobs.bin_commit) deferred_valid <= 1'b0;

          if (error_defer) begin
            deferred_valid <= 1'b1;
            if (!deferred_valid || error.tag.bin < deferred_bin) deferred_bin <= error.tag.bin;
          end

          if (error_hit) begin
            deferred_valid <= 1'b0;
            drain_accepted <= 1'b0;
            end_status     <= STATUS_AXI_ERROR;
            end_fail_bin   <= error_bin;
            if (error_noise) begin
              state <= SERVE_ABORT;
            end else begin
              state        <= SERVE_CUT;
              fail_pending <= 1'b1;
            end
          end
        end

        // Wait for a command already offered, then run the discarded slot
        // again with the safe schedule.
        SERVE_DRAIN: begin
          if (slots.valid) begin
            if (slots.ready) drain_accepted <= 1'b1;
          end else begin
            state         <= SERVE_RUN;
            retry_open    <= 1'b1;
            issue_safe    <= 1'b1;
            issue_bin     <= commit_bin;
            issue_carrier <= commit_carrier;
            issue_rate    <= commit_rate;
            if (!noise_committed) begin
              issue_noise   <= 1'b1;
              issue_new_job <= 1'b0;
            end
          end
        end

        SERVE_CUT: begin
          if (slots.valid) begin
            if (slots.ready) drain_accepted <= 1'b1;
          end else begin
            state <= SERVE_RUN;
          end
        end

        SERVE_ABORT: begin
          if (slots.valid) begin
            if (slots.ready) drain_accepted <= 1'b1;
          end else begin
            state <= SERVE_END;
          end
        end

        SERVE_END: begin
          if (jobs.end_ready) begin
            state   <= SERVE_IDLE;
            running <= 1'b0;
          end
        end

        default: state <= SERVE_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Slot commands
  // ===========================================================================

  sbk_slot_cmd_t command;

  always_comb begin
    command           = '0;
    command.tag.ctx   = active_ctx;
    command.tag.job   = active_job;
    command.tag.bin   = issue_noise ? '0 : issue_bin;
    command.tag.noise = issue_noise;
    command.safe      = issue_safe;
    command.new_job   = !issue_noise && issue_new_job;
    command.mode      = desc.mode;
    command.channel   = desc.channel;
    command.k         = desc.k;
    command.log2_w    = desc.log2_w;
    command.w0        = desc.w0;
    command.data_set  = desc.data_set;
    command.pilot_set = desc.pilot_set;
    command.noise_set = desc.noise_set;
    command.carrier   = issue_carrier;
    command.rate      = issue_rate;
    command.start     = desc.start;
    command.source    = desc.source;
    command.base      = desc.base;
    command.threshold = desc.threshold;
    command.last_bin  = !issue_noise && issue_bin == desc.bin_count - BIN_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots.valid <= 1'b0;
      slots.cmd   <= '0;
    end else if (load_command) begin
      slots.valid <= 1'b1;
      slots.cmd   <= command;
    end else if (slots.ready) begin
      slots.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Job start, end and kill
  // ===========================================================================

  always_comb begin
    jobs.start_valid     = state == SERVE_START;
    jobs.start_tag       = '0;
    jobs.start_tag.ctx   = active_ctx;
    jobs.start_tag.job   = active_job;
    jobs.start_threshold = desc.threshold;

    jobs.end_valid       = state == SERVE_END;
    jobs.end_tag         = '0;
    jobs.end_tag.ctx     = active_ctx;
    jobs.end_tag.job     = active_job;
    jobs.end_status      = end_status;
    jobs.end_fail_bin    = end_fail_bin;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill.valid     <= 1'b0;
      kill.tag       <= '0;
      kill.whole_job <= 1'b0;
    end else begin
      kill.valid     <= kill_request;
      kill.tag.ctx   <= active_ctx;
      kill.tag.job   <= active_job;
      kill.tag.bin   <= kill_bin;
      kill.tag.noise <= 1'b0;
      kill.whole_job <= kill_whole;
    end
  end

  // ===========================================================================
  // Context setup
  // ===========================================================================

  // Contexts are served in turn with one job at a time, so weights,
  // priorities, partitions and timeouts are not yet applied.
  assign contexts.abort_ready = 1'b0;
  assign contexts.slot_valid  = slots.valid && slots.ready;
  assign contexts.slot_ctx    = slots.cmd.tag.ctx;

  logic unused_contexts;
  assign unused_contexts = ^{contexts.cfg, contexts.abort_valid, contexts.abort_ctx,
                             contexts.ring_room, contexts.held};

endmodule
