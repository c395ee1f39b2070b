// =============================================================================
// sbk_peak_filter_formal.sv : peak unit kill filter proof harness
// =============================================================================

module sbk_peak_filter_formal
  import sbk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start_valid,
    input logic [     CTX_W-1:0] start_ctx,
    input logic                  kill_valid,
    input logic [     CTX_W-1:0] kill_ctx,
    input logic                  kill_whole,
    input logic [SLOT_SEQ_W-1:0] kill_first,
    input logic [SLOT_SEQ_W-1:0] kill_last,
    input logic                  result_valid,
    input logic [     CTX_W-1:0] result_ctx,
    input logic [SLOT_SEQ_W-1:0] result_seq,
    input logic                  result_end,
    input logic                  result_overflow,
    input logic                  stamp,
    input logic                  unstamp
);

  localparam int NUMBERS = 1 << SLOT_SEQ_W;
  localparam logic [CTX_W-1:0] WATCHED = '0;

  logic [SLOT_SEQ_W-1:0] head;
  logic                  stale;

  sbk_peak_filter u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ctx     (start_ctx),
      .start_seq     (head),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_whole    (kill_whole),
      .kill_first    (kill_first),
      .kill_last     (kill_last),
      .result_valid  (result_valid),
      .result_ctx    (result_ctx),
      .result_seq    (result_seq),
      .result_discard(result_end && result_overflow),
      .stale         (stale)
  );

  // ===========================================================================
  // Watched context
  // ===========================================================================

  // One context is followed by a model of its slots and of the kill rule in
  // their own terms. A number
  // becomes live when it is stamped and dead when a kill covers it, or when
  // a discard comes before it, because the discard's kill will cover it.
  logic                  running;
  logic                  whole;
  logic [SLOT_SEQ_W-1:0] first;        // job's first number
  logic [SLOT_SEQ_W-1:0] low;          // last result, or first - 1
  logic                  closed;       // last result ended its slot
  logic [SLOT_SEQ_W-1:0] stamped;      // numbers stamped in the job, saturating
  logic [   NUMBERS-1:0] dead;
  logic [   NUMBERS-1:0] cut;          // dead through a kill
  logic                  fence;
  logic                  fence_new;    // first cycle of the fence
  logic [SLOT_SEQ_W-1:0] fence_seq;

  logic                  started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  logic watched_start;
  logic watched_kill;
  logic watched_result;
  logic kill_empty;
  logic kill_covers_fence;
  logic expect_stale;

  function automatic logic inside_range(input logic [SLOT_SEQ_W-1:0] value,
                                  input logic [SLOT_SEQ_W-1:0] from,
                                  input logic [SLOT_SEQ_W-1:0] to);
    return SLOT_SEQ_W'(value - from) <= SLOT_SEQ_W'(to - from);
  endfunction

  always_comb begin
    watched_start  = start_valid && start_ctx == WATCHED;
    watched_kill   = kill_valid && kill_ctx == WATCHED;
    watched_result = result_valid && result_ctx == WATCHED;
    kill_empty     = kill_last == kill_first - SLOT_SEQ_W'(1);
    kill_covers_fence = kill_whole ||
                        (!kill_empty && inside_range(fence_seq, kill_first, kill_last));

    expect_stale = whole || dead[result_seq] ||
                   (watched_kill && (kill_whole ||
                                     (!kill_empty && inside_range(result_seq, kill_first, kill_last))));
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    assume (rst_n == started);

    // The prove task follows one context alone, and the contexts task lets
    // the other three take any traffic
`ifdef ONE_CONTEXT
    assume (start_ctx == WATCHED && kill_ctx == WATCHED && result_ctx == WATCHED);
`endif

    // A job starts on an idle context. Kills and results come only for the
    // running job, as the peak unit passes them on.
    if (watched_start) assume (!running);
    if (watched_kill || watched_result || stamp || unstamp) assume (running && !watched_start);

    // The scheduler stamps at most SLOTS_IN_FLIGHT numbers after the last
    // result, and none after a whole-job kill or while a discard's kill is
    // pending. A preempted slot, the newest, live and without results, gives
    // its number back.
    if (stamp)
      assume (!whole && (!fence || fence_new) &&
              SLOT_SEQ_W'(head - low) <= SLOT_SEQ_W'(SLOTS_IN_FLIGHT));
    if (unstamp)
      assume (!stamp && !whole && (!fence || fence_new) && !watched_result && !watched_kill &&
              stamped != '0 && head - SLOT_SEQ_W'(1) != low && !cut[head-SLOT_SEQ_W'(1)] &&
              (!dead[head-SLOT_SEQ_W'(1)] || fence_new));

    // The scheduler sees a discard a cycle after the filter, so in the
    // fence's first cycle it can still stamp a number or preempt the newest
    // slot, which the discard has made dead. It stamps nothing in the cycle
    // of its own kill pulse, because it drains from the kill's cause on.
    if (stamp && fence_new) assume (!watched_kill);

    // A kill cuts from a stamped number of the job to the newest one, or
    // cuts nothing.
    if (watched_kill && !kill_whole && !kill_empty)
      assume (kill_last == head - SLOT_SEQ_W'(1) &&
              SLOT_SEQ_W'(head - kill_first) <= stamped &&
              SLOT_SEQ_W'(head - kill_first) <= SLOT_SEQ_W'(SLOTS_IN_FLIGHT + 1));

    // Results come in issue order from stamped numbers, and a slot sends
    // nothing after its bin end or noise result
    if (watched_result) begin
      assume (SLOT_SEQ_W'(result_seq - low) <= SLOT_SEQ_W'(head - SLOT_SEQ_W'(1) - low));
      assume (result_seq != low || !closed);
    end
  end

  // ===========================================================================
  // Model
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      running   <= 1'b0;
      whole     <= 1'b0;
      first     <= '0;
      low       <= '0;
      closed    <= 1'b0;
      stamped   <= '0;
      dead      <= '0;
      cut       <= '0;
      fence     <= 1'b0;
      fence_new <= 1'b0;
      fence_seq <= '0;
    end else begin
      fence_new <= 1'b0;

      // A number stamped under the fence dies with the discard's kill
      if (stamp) begin
        head       <= head + SLOT_SEQ_W'(1);
        dead[head] <= fence;
        cut[head]  <= 1'b0;
        if (stamped != '1) stamped <= stamped + SLOT_SEQ_W'(1);
      end
      if (unstamp) begin
        head <= head - SLOT_SEQ_W'(1);
        if (stamped != '1) stamped <= stamped - SLOT_SEQ_W'(1);
      end

      if (watched_kill) begin
        if (kill_whole) whole <= 1'b1;
        else if (!kill_empty) begin
          for (int n = 0; n < NUMBERS; n++) begin
            if (inside_range(SLOT_SEQ_W'(n), kill_first, kill_last)) begin
              dead[n] <= 1'b1;
              cut[n]  <= 1'b1;
            end
          end
        end
        if (fence && kill_covers_fence) fence <= 1'b0;
      end

      if (watched_result) begin
        low    <= result_seq;
        closed <= result_end;
        // A slot stamped in the cycle of the discard is killed with the rest
        if (result_end && result_overflow && !expect_stale) begin
          fence     <= 1'b1;
          fence_new <= 1'b1;
          fence_seq <= result_seq;
          for (int n = 0; n < NUMBERS; n++) begin
            if (n != result_seq &&
                SLOT_SEQ_W'(n - result_seq) < SLOT_SEQ_W'(head + SLOT_SEQ_W'(stamp) - result_seq))
              dead[n] <= 1'b1;
          end
        end
      end

      if (watched_start) begin
        running <= 1'b1;
        whole   <= 1'b0;
        first   <= head;
        low     <= head - SLOT_SEQ_W'(1);
        closed  <= 1'b1;
        stamped <= '0;
        dead    <= '0;
        cut     <= '0;
        fence   <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================

  // A result of the watched context is dropped exactly when its slot is dead
  always_comb begin
    if (rst_n && watched_result) assert (stale == expect_stale);
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // The filter's state is tied to the model, so that an unreachable state
  // cannot start a counterexample. A kill reaches the filter's map a cycle
  // after the model, and the filter drops everything behind a discard
  // through its fence where the model marks the numbers.
  logic [   NUMBERS-1:0] design_dead;
  logic [SLOT_SEQ_W-1:0] design_seen;
  logic                  design_fence;
  logic [SLOT_SEQ_W-1:0] design_fence_seq;
  logic                  pending;
  logic                  pending_whole;
  logic [SLOT_SEQ_W-1:0] pending_first;
  logic [SLOT_SEQ_W-1:0] pending_last;
  logic                  pending_empty;

  assign design_dead      = u_filter.dead[WATCHED];
  assign design_seen      = u_filter.seen_seq[WATCHED];
  assign design_fence     = u_filter.fence_valid[WATCHED];
  assign design_fence_seq = u_filter.fence_seq[WATCHED];
  assign pending          = u_filter.kill_q_valid && u_filter.kill_q_ctx == WATCHED;
  assign pending_whole    = u_filter.kill_q_whole;
  assign pending_first    = u_filter.kill_q_first;
  assign pending_last     = u_filter.kill_q_last;
  assign pending_empty    = pending_last == pending_first - SLOT_SEQ_W'(1);

  function automatic logic in_window(input logic [SLOT_SEQ_W-1:0] value);
    return SLOT_SEQ_W'(value - low) <= SLOT_SEQ_W'(head - SLOT_SEQ_W'(1) - low);
  endfunction

  always_comb begin
    if (rst_n) begin
      assert (design_seen == low);
      assert (!pending || running);
      if (running) begin
        assert (head != low && SLOT_SEQ_W'(head - low) <= SLOT_SEQ_W'(SLOTS_IN_FLIGHT + 1));
        assert (stamped == '1 || SLOT_SEQ_W'(head - first) == stamped);
        assert (!fence_new || fence);
        if (fence)
          assert (design_fence && design_fence_seq == fence_seq && !whole &&
                  inside_range(low, fence_seq, head - SLOT_SEQ_W'(1)) &&
                  (low != fence_seq || closed));
        if (design_fence && !fence)
          assert (pending && (pending_whole ||
                              (!pending_empty &&
                               inside_range(design_fence_seq, pending_first, pending_last))));
        if (!whole) assert (!(pending && pending_whole));
        if (pending && !pending_whole && !pending_empty) assert (in_window(pending_last));
        for (int n = 0; n < NUMBERS; n++) begin
          logic pending_cut;
          logic behind_fence;
          pending_cut = pending && (pending_whole ||
                        (!pending_empty && inside_range(SLOT_SEQ_W'(n), pending_first, pending_last) &&
                         inside_range(SLOT_SEQ_W'(n), design_seen, pending_last)));
          behind_fence = design_fence && SLOT_SEQ_W'(n) != design_fence_seq &&
                         inside_range(SLOT_SEQ_W'(n), design_fence_seq, head - SLOT_SEQ_W'(1));
          if (whole) begin
            if (in_window(SLOT_SEQ_W'(n))) assert (design_dead[n] || pending_cut);
          end else if (in_window(SLOT_SEQ_W'(n))) begin
            assert (dead[n] == (design_dead[n] || pending_cut || behind_fence));
            assert (cut[n] == (design_dead[n] || pending_cut));
          end else begin
            assert (!design_dead[n]);
          end
        end
      end
    end
  end

`ifdef CHECK_COVER
  // ===========================================================================
  // Reach
  // ===========================================================================

  // Number stamped in the first cycle of a fence
  logic                  late_valid;
  logic [SLOT_SEQ_W-1:0] late_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      late_seq   <= '0;
    end else if (watched_start) begin
      late_valid <= 1'b0;
    end else if (stamp && fence_new) begin
      late_valid <= 1'b1;
      late_seq   <= head;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (stamp && fence_new);
      cover (unstamp && fence_new);
      cover (watched_result && late_valid && result_seq == late_seq && !design_fence && stale);
    end
  end
`endif

  logic unused;
  assign unused = ^first;

endmodule
