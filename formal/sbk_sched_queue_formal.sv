// =============================================================================
// sbk_sched_queue_formal.sv : descriptor queue proof harness
// =============================================================================

module sbk_sched_queue_formal
  import sbk_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          submit_valid,
    input logic            [    CTX_W-1:0]               submit_ctx,
    input logic            [DESC_WORDS-1:0][       31:0] submit_words,
    input logic                                          slot_ready,
    input logic                                          slot_busy,
    input logic                                          slot_waiting,
    input logic                                          start_ready,
    input logic                                          bin_valid,
    input sbk_tag_t                                      bin_tag,
    input logic                                          bin_commit,
    input logic                                          end_ready,
    input logic                                          done_valid,
    input logic            [    CTX_W-1:0]               done_ctx,
    input logic                                          error_valid,
    input sbk_tag_t                                      error_tag,
    input sbk_ctx_cfg_t    [       CTX-1:0]              cfg,
    input logic                                          abort_valid,
    input logic            [    CTX_W-1:0]               abort_ctx,
    input logic            [       CTX-1:0]              ring_room,
    input logic            [       CTX-1:0]              held,
    input sbk_slot_state_e [           1:0]              slot_state,
    input logic            [           1:0][  CTX_W-1:0] slot_owner,
    input logic                                          slot_joined,
    input logic                                          code_valid,
    input logic                                          code_ready,
    input logic            [CODE_SET_W-1:0]              code_set,
    input logic            [           8:0]              code_word,
    input logic            [ SEC_LEN_W-1:0]              code_length
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  sbk_submit_if submit ();
  sbk_slot_if   slots ();
  sbk_job_if    jobs ();
  sbk_kill_if   kill ();
  sbk_error_if  error ();
  sbk_ctx_if    contexts ();

  assign submit.valid        = submit_valid;
  assign submit.ctx          = submit_ctx;
  assign submit.words        = submit_words;
  assign slots.ready         = slot_ready;
  assign slots.busy          = slot_busy;
  assign slots.waiting       = slot_waiting;
  assign jobs.start_ready    = start_ready;
  assign jobs.bin_valid      = bin_valid;
  assign jobs.bin_tag        = bin_tag;
  assign jobs.bin_commit     = bin_commit;
  assign jobs.end_ready      = end_ready;
  assign jobs.done_valid     = done_valid;
  assign jobs.done_ctx       = done_ctx;
  assign error.valid         = error_valid;
  assign error.tag           = error_tag;
  assign contexts.cfg        = cfg;
  assign contexts.abort_valid = abort_valid;
  assign contexts.abort_ctx  = abort_ctx;
  assign contexts.ring_room  = ring_room;
  assign contexts.held       = held;

  sbk_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .submit     (submit),
      .slots      (slots),
      .jobs       (jobs),
      .kill       (kill),
      .error      (error),
      .contexts   (contexts),
      .slot_state (slot_state),
      .slot_owner (slot_owner),
      .slot_joined(slot_joined),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_set   (code_set),
      .code_word  (code_word),
      .code_length(code_length)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Reset in the first cycle only. A submission is held with its context
  // until answered, and a record is freed only after it was taken.
  logic [CTX-1:0] record_out;
  logic           end_fire;

  assign end_fire = jobs.end_valid && jobs.end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_out <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (end_fire && jobs.end_tag.ctx == CTX_W'(c)) record_out[c] <= 1'b1;
        else if (done_valid && done_ctx == CTX_W'(c)) record_out[c] <= 1'b0;
      end
    end
  end

  logic             submit_held;
  logic [CTX_W-1:0] submit_held_ctx;

  always_ff @(posedge clk) begin
    submit_held     <= rst_n && submit_valid && !submit.done;
    submit_held_ctx <= submit_ctx;
  end

  always_comb begin
    assume (rst_n == started);
    if (submit_held) assume (submit_valid && submit_ctx == submit_held_ctx);
    if (done_valid) assume (record_out[done_ctx]);
  end

  // ===========================================================================
  // Job engines, cut in the script and held to their contract
  // ===========================================================================

  // An engine is idle from reset until it is begun and again once its end
  // is granted. It keeps the job number it was begun with, asks to end only
  // after its start, holds the request until the grant and never reports a
  // flush.
  logic [CTX-1:0]            engine_run;
  logic [CTX-1:0]            engine_started;
  logic [CTX-1:0]            engine_asked;
  logic [CTX-1:0][JOB_W-1:0] engine_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_run     <= '0;
      engine_started <= '0;
      engine_asked   <= '0;
      engine_job     <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (u_sched.job_begin[c]) begin
          engine_run[c] <= 1'b1;
          engine_job[c] <= u_sched.begin_job;
        end
        if (u_sched.job_start_done[c]) engine_started[c] <= 1'b1;
        if (u_sched.job_end_req[c]) engine_asked[c] <= 1'b1;
        if (u_sched.job_end_grant[c]) begin
          engine_run[c]     <= 1'b0;
          engine_started[c] <= 1'b0;
          engine_asked[c]   <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      assume (u_sched.job_idle[c] == !engine_run[c]);
      assume (u_sched.job_number[c] == engine_job[c]);
      if (u_sched.job_end_req[c]) assume (engine_started[c]);
      if (engine_asked[c]) assume (u_sched.job_end_req[c]);
      assume (u_sched.job_end_status[c] != STATUS_FLUSHED);
    end
  end

  // ===========================================================================
  // Reference counts and named resources
  // ===========================================================================

  // Jobs of a context are numbered from 0 in acceptance order. A context
  // never holds more than QUEUE_DEPTH of them, so the low job bits name the
  // reference entry.
  localparam int KEY_W = $clog2(QUEUE_DEPTH);

  logic [CTX-1:0][JOB_W-1:0]                     accepted;
  logic [CTX-1:0][JOB_W-1:0]                     ended;
  logic [CTX-1:0][JOB_W-1:0]                     freed;
  logic [CTX-1:0][QUEUE_DEPTH-1:0]               live;
  logic [CTX-1:0][QUEUE_DEPTH-1:0][CODE_SETS-1:0] live_sets;
  logic [CTX-1:0][QUEUE_DEPTH-1:0][1:0]          live_slots;
  logic [CODE_SETS-1:0]                          named_sets;
  logic [1:0]                                    named_slots;
  logic                                          accept_now;

  assign accept_now = submit.done && submit.status == SUBMIT_ACCEPTED;

  always_ff @(posedge clk) begin
    if (u_sched.check_finish) begin
      named_sets  <= u_sched.check_sets;
      named_slots <= u_sched.check_slots;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      ended    <= '0;
      freed    <= '0;
      live     <= '0;
    end else begin
      if (accept_now) begin
        accepted[submit_ctx] <= accepted[submit_ctx] + JOB_W'(1);
        live[submit_ctx][submit.job[KEY_W-1:0]] <= 1'b1;
        live_sets[submit_ctx][submit.job[KEY_W-1:0]] <= named_sets;
        live_slots[submit_ctx][submit.job[KEY_W-1:0]] <= named_slots;
      end
      if (end_fire) ended[jobs.end_tag.ctx] <= ended[jobs.end_tag.ctx] + JOB_W'(1);
      if (done_valid) begin
        freed[done_ctx] <= freed[done_ctx] + JOB_W'(1);
        live[done_ctx][freed[done_ctx][KEY_W-1:0]] <= 1'b0;
      end
    end
  end

  // Named sets and slots per context, from the reference and from the
  // queue entries
  logic [CTX-1:0][CODE_SETS-1:0] context_sets;
  logic [CTX-1:0][1:0]           context_slots;
  logic [CTX-1:0][CODE_SETS-1:0] queue_sets;
  logic [CTX-1:0][1:0]           queue_slots;
  logic [CODE_SETS-1:0]          busy_sets;
  logic [1:0]                    busy_slots;

  always_comb begin
    busy_sets  = '0;
    busy_slots = '0;
    for (int c = 0; c < CTX; c++) begin
      context_sets[c]  = (accept_now && submit_ctx == CTX_W'(c)) ? named_sets : '0;
      context_slots[c] = (accept_now && submit_ctx == CTX_W'(c)) ? named_slots : '0;
      queue_sets[c]    = '0;
      queue_slots[c]   = '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (live[c][e]) begin
          context_sets[c]  |= live_sets[c][e];
          context_slots[c] |= live_slots[c][e];
        end
        if (u_sched.entry_used[c][e]) begin
          queue_sets[c]  |= u_sched.entry_sets[c][e];
          queue_slots[c] |= u_sched.entry_slots[c][e];
        end
      end
      busy_sets  |= context_sets[c];
      busy_slots |= context_slots[c];
    end
  end

  // Jobs accepted by each context's last abort. An abort flushes only
  // entries of its own context that were waiting at that moment.
  logic [CTX-1:0][JOB_W-1:0] abort_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_mark <= '0;
    end else if (u_sched.abort_fire) begin
      abort_mark[abort_ctx] <= accepted[abort_ctx] + JOB_W'(accept_now && submit_ctx == abort_ctx);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] open_jobs;

  always_comb begin
    for (int c = 0; c < CTX; c++) open_jobs[c] = accepted[c] - freed[c];
  end

  // Records produced and not yet freed, and jobs taken off the waiting
  // entries and not yet ended
  logic [CTX-1:0] pending;
  logic [CTX-1:0] taken;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      pending[c] = record_out[c] || (jobs.end_valid && jobs.end_tag.ctx == CTX_W'(c));
      taken[c]   = engine_run[c] || (u_sched.beginning[c] && (u_sched.begin_state == 3'd2 ||
                                                              u_sched.begin_state == 3'd3));
    end
  end

  always_comb begin
    if (rst_n) begin
      // Invariants that close the induction. States are compared as numbers,
      // because the front end cannot name another unit's enum members here.
      assert ($countones(u_sched.u_check.step) <= 1);
      assert ((u_sched.u_check.step != '0) == (u_sched.check_state == 2'd1));
      if (submit.done) assert (u_sched.check_state == 2'd2 && submit_ctx == u_sched.check_ctx);
      if (u_sched.begin_state == 3'd0) assert (u_sched.beginning == '0);
      else assert (u_sched.beginning == CTX'(1) << u_sched.begin_ctx);
      assert (u_sched.begin_state <= 3'd4);
      if (u_sched.check_state == 2'd1) assert (submit_valid && submit_ctx == u_sched.check_ctx);
      for (int c = 0; c < CTX; c++) begin
        assert (u_sched.record_pending[c] == pending[c]);
        assert (!(record_out[c] && jobs.end_valid && jobs.end_tag.ctx == CTX_W'(c)));
        assert (ended[c] == freed[c] + JOB_W'(record_out[c]));
        if (jobs.end_valid && jobs.end_tag.ctx == CTX_W'(c)) assert (jobs.end_tag.job == freed[c]);
        assert (u_sched.queue_count[c] <= COUNT_W'(QUEUE_DEPTH));
        assert (u_sched.queue_tail[c] == u_sched.queue_head[c] + KEY_W'(u_sched.queue_count[c]));
        assert (u_sched.queue_next[c] == u_sched.queue_head[c] + KEY_W'(pending[c]) + KEY_W'(taken[c]));
        assert (u_sched.queue_waiting[c] == u_sched.queue_count[c] - COUNT_W'(pending[c]) -
                                            COUNT_W'(taken[c]));
        assert (COUNT_W'(pending[c]) + COUNT_W'(taken[c]) <= u_sched.queue_count[c]);
        assert (u_sched.flush_count[c] <= u_sched.queue_waiting[c]);
        if (accept_now && submit_ctx == CTX_W'(c))
          assert (u_sched.queue_waiting[c] > u_sched.flush_count[c] +
                  COUNT_W'(u_sched.beginning[c] && u_sched.begin_state == 3'd1));
        assert (u_sched.job_next[c] == freed[c] + JOB_W'(u_sched.queue_count[c]));
        assert (accepted[c] == u_sched.job_next[c] -
                               JOB_W'(accept_now && submit_ctx == CTX_W'(c)));
        if (engine_run[c]) assert (engine_job[c] == freed[c] + JOB_W'(pending[c]));
        if (engine_asked[c]) assert (engine_started[c]);
        if (engine_started[c]) assert (engine_run[c]);
        if (u_sched.beginning[c] && u_sched.begin_state != 3'd4) assert (!engine_run[c]);
        if (u_sched.beginning[c] && u_sched.begin_state == 3'd4)
          assert (engine_run[c] && !engine_started[c]);
        if (u_sched.beginning[c] && (u_sched.begin_state == 3'd2 || u_sched.begin_state == 3'd3))
          assert (u_sched.begin_job == freed[c] + JOB_W'(pending[c]));
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          assert (u_sched.entry_used[c][u_sched.queue_head[c] + KEY_W'(k)] ==
                  (COUNT_W'(k) < u_sched.queue_count[c]));
          if (COUNT_W'(k) < u_sched.queue_count[c])
            assert (u_sched.entry_job[c][u_sched.queue_head[c] + KEY_W'(k)] == freed[c] + JOB_W'(k));
          assert (live[c][freed[c][KEY_W-1:0] + KEY_W'(k)] == (JOB_W'(k) < open_jobs[c]));
          if (JOB_W'(k) < open_jobs[c]) begin
            assert (live_sets[c][freed[c][KEY_W-1:0] + KEY_W'(k)] ==
                    u_sched.entry_sets[c][u_sched.queue_head[c] + KEY_W'(k)]);
            assert (live_slots[c][freed[c][KEY_W-1:0] + KEY_W'(k)] ==
                    u_sched.entry_slots[c][u_sched.queue_head[c] + KEY_W'(k)]);
          end
        end
      end
      if (accept_now) begin
        assert (named_sets == u_sched.entry_sets[submit_ctx][u_sched.queue_tail[submit_ctx] - KEY_W'(1)]);
        assert (named_slots == u_sched.entry_slots[submit_ctx][u_sched.queue_tail[submit_ctx] - KEY_W'(1)]);
      end
`ifdef CHECK_ORDER
      // Each record names the context's oldest accepted job without one,
      // and a flushed record only a job that has not begun
      if (end_fire) begin
        assert (jobs.end_tag.job == ended[jobs.end_tag.ctx]);
        assert (ended[jobs.end_tag.ctx] != accepted[jobs.end_tag.ctx]);
      end
      for (int c = 0; c < CTX; c++) begin
        if (u_sched.job_begin[c]) assert (!engine_run[c]);
        assert (ended[c] - freed[c] <= JOB_W'(1));
      end
      if (accept_now) assert (submit.job == accepted[submit_ctx]);
`endif
`ifdef CHECK_FLUSH
      // A flushed record names a job accepted before its context's last
      // abort, and flushing entries stay within those jobs
      for (int c = 0; c < CTX; c++) begin
        if (u_sched.flush_count[c] != '0)
          assert (abort_mark[c] - freed[c] >= JOB_W'(pending[c]) + JOB_W'(taken[c]) +
                                               JOB_W'(u_sched.flush_count[c]));
        if (u_sched.flush_count[c] != '0 || (jobs.end_valid && jobs.end_tag.ctx == CTX_W'(c) &&
                                             jobs.end_status == STATUS_FLUSHED))
          assert (abort_mark[c] - freed[c] >= JOB_W'(1) &&
                  abort_mark[c] - freed[c] <= JOB_W'(u_sched.queue_count[c]));
      end
      if (end_fire && jobs.end_status == STATUS_FLUSHED)
        assert (abort_mark[jobs.end_tag.ctx] - jobs.end_tag.job - JOB_W'(1) < JOB_W'(QUEUE_DEPTH));
`endif
`ifdef CHECK_DEPTH
      for (int c = 0; c < CTX; c++) begin
        assert (open_jobs[c] <= JOB_W'(QUEUE_DEPTH));
        assert (submit.queued[c] == COUNT_W'(open_jobs[c]) +
                                    COUNT_W'(accept_now && submit_ctx == CTX_W'(c)));
      end
`endif
`ifdef CHECK_OWNER
      // A set or slot named by a job is reported busy until its record is
      // freed, and no longer than that
      for (int c = 0; c < CTX; c++) begin
        assert (queue_sets[c] == context_sets[c]);
        assert (queue_slots[c] == context_slots[c]);
      end
      assert (submit.code_busy == busy_sets);
      assert (submit.slot_busy == busy_slots);
`endif
    end
  end

endmodule
