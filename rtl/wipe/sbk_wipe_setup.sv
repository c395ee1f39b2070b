// =============================================================================
// sbk_wipe_setup.sv : block start state and snapshot read requests
// =============================================================================

module sbk_wipe_setup
  import sbk_pkg::*;
  import sbk_wipe_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  // block commands
  input  logic            cmd_valid,
  input  sbk_block_cmd_t  cmd,
  output logic            cmd_ready,

  // kill broadcast
  input  logic            kill_valid,
  input  sbk_tag_t        kill_tag,
  input  logic            kill_whole_job,

  // snapshot read requests
  output logic            req_valid,
  output sbk_read_req_t   req,
  input  logic            req_ready,
  input  logic            req_space,
  output logic            req_killed,

  // blocks ready for the position generator
  output logic            block_valid,
  output sbk_wipe_block_t block,
  output logic            block_killed,
  input  logic            block_pop
);

  localparam int BLOCK_SLOTS = 2;
  localparam int SHIFT       = LOG2_NP;                      // N_P outputs
  localparam int HIGH_W      = RATE_W + SHIFT + 2 - FRAC_W;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_LOW,
    SETUP_HIGH,
    SETUP_COUNT,
    SETUP_REQUEST
  } setup_state_e;

  setup_state_e                  state;
  sbk_block_cmd_t                cmd_q;
  logic                          push_index;
  logic                          killed_q;
  logic                          killed_now;

  logic [SNAP_IDX_W-1:0]         start_index;
  logic [FRAC_W-1:0]             start_frac;
  logic [NCO_W-1:0]              start_phase;

  // state of the block that continues the current one
  logic [SNAP_IDX_W-1:0]         next_index;
  logic [FRAC_W-1:0]             next_frac;
  logic [NCO_W-1:0]              next_phase;

  // intermediate sums
  logic [FRAC_W:0]               next_low;               // start + N_P r
  logic [FRAC_W:0]               end_low;                // start + 2 N_P r
  logic [FRAC_W:0]               end_low_less;           // start + (2 N_P - 1) r
  logic [LANE_STEP_W-1:0]        rate3;
  logic [NCO_W-1:0]              carrier3;
  logic [SNAP_IDX_W-1:0]         pending_index;
  logic [FRAC_W-1:0]             pending_frac;
  logic [NCO_W-1:0]              pending_phase;

  logic [RATE_W+SHIFT-1:0]       rate_span;              // N_P r
  logic [RATE_W+SHIFT:0]         rate_span2;             // 2 N_P r
  logic [HIGH_W-1:0]             count_high;

  logic                          queue_full;
  logic                          request_done;

  assign killed_now = killed_q || (kill_valid && kill_hits(kill_tag, kill_whole_job, cmd_q.tag));
  assign req_killed = killed_now;
  assign rate_span  = (RATE_W + SHIFT)'(cmd_q.rate) << SHIFT;
  assign rate_span2 = (RATE_W + SHIFT + 1)'(cmd_q.rate) << (SHIFT + 1);
  assign cmd_ready  = rst_n && state == SETUP_IDLE;

  assign request_done = req_valid && req_ready;

  // ===========================================================================
  // Setup sequence, one add of at most 32 bits per step
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= SETUP_IDLE;
      killed_q  <= 1'b0;
      req_valid <= 1'b0;
    end else begin
      case (state)
        SETUP_IDLE: begin
          if (cmd_valid) begin
            killed_q <= kill_valid && kill_hits(kill_tag, kill_whole_job, cmd.tag);
            state    <= SETUP_LOW;
          end
        end

        SETUP_LOW: begin
          killed_q <= killed_now;
          state    <= SETUP_HIGH;
        end

        SETUP_HIGH: begin
          killed_q <= killed_now;
          state    <= SETUP_COUNT;
        end

        SETUP_COUNT: begin
          killed_q <= killed_now;
          state    <= SETUP_REQUEST;
        end

        SETUP_REQUEST: begin
          killed_q <= killed_now;
          if (!req_valid) begin
            if (killed_now) state <= SETUP_IDLE;
            else if (req_space && !queue_full) req_valid <= 1'b1;
          end else if (req_ready) begin
            req_valid <= 1'b0;
            state     <= SETUP_IDLE;
          end
        end

        default: state <= SETUP_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Start state and request arithmetic
  // ===========================================================================

  always_ff @(posedge clk) begin
    case (state)
      SETUP_IDLE: begin
        cmd_q <= cmd;
        if (cmd.block == '0) begin
          start_frac  <= '0;
          start_phase <= '0;
        end else begin
          start_frac  <= next_frac;
          start_phase <= next_phase;
        end
      end

      SETUP_LOW: begin
        start_index <= (cmd_q.block == '0) ? cmd_q.start : next_index;
        next_low <= {1'b0, start_frac} + {1'b0, rate_span[FRAC_W-1:0]};
        end_low  <= {1'b0, start_frac} + {1'b0, rate_span2[FRAC_W-1:0]};
        rate3    <= {1'b0, cmd_q.rate} + {cmd_q.rate, 1'b0};
        carrier3 <= cmd_q.carrier + {cmd_q.carrier[NCO_W-2:0], 1'b0};
      end

      SETUP_HIGH: begin
        pending_index <= start_index + SNAP_IDX_W'(rate_span[RATE_W+SHIFT-1:FRAC_W])
                       + SNAP_IDX_W'(next_low[FRAC_W]);
        pending_frac  <= next_low[FRAC_W-1:0];
        pending_phase <= start_phase + (cmd_q.carrier << SHIFT);
        end_low_less  <= {1'b0, end_low[FRAC_W-1:0]} + {1'b0, ~cmd_q.rate[FRAC_W-1:0]} + 1'b1;
      end

      SETUP_COUNT: begin
        req.tag    <= cmd_q.tag;
        req.first  <= start_index - 1'b1;
        req.count  <= SNAP_IDX_W'(count_high);
        req.source <= cmd_q.source;
        req.base   <= cmd_q.base;
      end

      default: ;
    endcase
  end

  // The last output lies at start + (2 N_P - 1) r, and the request runs
  // from floor(P) - 1 of the first output to floor(P) + 2 of the last.
  assign count_high = HIGH_W'(rate_span2[RATE_W+SHIFT:FRAC_W])
                    + HIGH_W'(end_low[FRAC_W]) + HIGH_W'(end_low_less[FRAC_W])
                    - HIGH_W'(cmd_q.rate[RATE_W-1:FRAC_W]) + HIGH_W'(3);

  // The next block's start is formed from this block's start instead of
  // being saved at output N_P. Both are P(k N_P + N_P) exactly, and this
  // way the next request can leave as soon as its command arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
      next_frac  <= '0;
      next_phase <= '0;
    end else if (state == SETUP_REQUEST && (request_done || (!req_valid && killed_now))) begin
      next_index <= pending_index;
      next_frac  <= pending_frac;
      next_phase <= pending_phase;
    end
  end

  // ===========================================================================
  // Block queue, entries can be killed while they wait
  // ===========================================================================

  sbk_wipe_block_t [BLOCK_SLOTS-1:0] queue;
  logic [BLOCK_SLOTS-1:0]            queue_killed;
  logic [1:0]                        queue_count;
  logic                              queue_push;
  logic                              queue_pop;
  sbk_wipe_block_t                   new_block;

  assign queue_full   = queue_count == 2'(BLOCK_SLOTS);
  assign queue_push   = request_done && !killed_now;
  assign queue_pop    = block_pop && block_valid;
  assign push_index   = queue_count[0] ^ queue_pop;
  assign block_valid  = queue_count != '0;
  assign block        = queue[0];
  assign block_killed = queue_killed[0];

  always_comb begin
    new_block          = '0;
    new_block.tag      = cmd_q.tag;
    new_block.block    = cmd_q.block;
    new_block.frac     = start_frac;
    new_block.phase    = start_phase;
    new_block.rate     = cmd_q.rate;
    new_block.rate3    = rate3;
    new_block.carrier  = cmd_q.carrier;
    new_block.carrier3 = carrier3;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count  <= '0;
      queue_killed <= '0;
    end else begin
      queue_count <= queue_count + 2'(queue_push) - 2'(queue_pop);
      for (int i = 0; i < BLOCK_SLOTS; i++) begin
        logic hit;
        logic shifted_killed;
        hit = kill_valid && kill_hits(kill_tag, kill_whole_job, queue[i].tag);
        if (i + 1 < BLOCK_SLOTS) begin
          shifted_killed = queue_killed[i+1] || (kill_valid && kill_hits(kill_tag, kill_whole_job, queue[i+1].tag));
        end else begin
          shifted_killed = 1'b0;
        end
        if (queue_pop) begin
          queue_killed[i] <= shifted_killed;
        end else begin
          queue_killed[i] <= queue_killed[i] || hit;
        end
      end
      if (queue_push) begin
        queue_killed[push_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      for (int i = 0; i + 1 < BLOCK_SLOTS; i++) queue[i] <= queue[i+1];
    end
    if (queue_push) queue[push_index] <= new_block;
  end

endmodule
