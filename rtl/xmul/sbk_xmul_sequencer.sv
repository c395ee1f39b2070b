// =============================================================================
// sbk_xmul_sequencer.sv : slot intake and FFT frame order
// =============================================================================

module sbk_xmul_sequencer
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  sbk_slot_if.sink    slots,
  sbk_block_if.source blocks,
  sbk_kill_if.sink    kill,

  // feeder
  output logic            feed_start,
  output sbk_feed_frame_t feed_frame,
  input  logic            feed_busy,

  // frames toward the output side
  output logic           out_push,
  output sbk_out_frame_t out_frame,
  input  logic           out_full,

  // spectrum store
  input logic [3:0]            spec_written,
  input logic [3:0][EXP_W-1:0] spec_exponent,
  input logic [3:0][ BL_W-1:0] spec_length,

  // secondary codes
  output logic [ CODE_SET_W-1:0] data_set,
  output logic [ CODE_SET_W-1:0] pilot_set,
  input  logic [SECONDARY_W-1:0] data_code,
  input  logic [SECONDARY_W-1:0] pilot_code,
  input  logic [  SEC_LEN_W-1:0] data_len,
  input  logic [  SEC_LEN_W-1:0] pilot_len,

  // bin header
  output logic         hdr_valid,
  input  logic         hdr_ready,
  output sbk_bin_hdr_t hdr,
  output logic         hdr_load
);

  localparam int ENTRIES = 2;
  localparam int COUNT_W = K_W + 1;

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_LAUNCH = 2'd1,
    ST_FEED   = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    PICK_NONE    = 2'd0,
    PICK_REPLICA = 2'd1,
    PICK_FORWARD = 2'd2,
    PICK_INVERSE = 2'd3
  } pick_e;

  typedef struct packed {
    logic               valid;
    sbk_slot_cmd_t      cmd;
    logic               parity;
    logic               started;
    logic [1:0]         replicas;    // replica or noise-code frames issued
    logic [COUNT_W-1:0] commands;    // block commands sent
    logic [COUNT_W-1:0] forwards;    // forward frames issued
    logic [COUNT_W-1:0] inverses;    // inverse groups issued
    logic               pilot_next;  // second frame of a dual group
  } entry_t;

  state_e                                         state;
  entry_t          [    ENTRIES-1:0]              entry;
  logic                                           slot_parity;
  logic            [            1:0]              signal_full;
  logic            [            1:0]              code_full;
  logic                                           forward_buffer;
  logic                                           inverse_buffer;
  logic            [     PLANES-1:0][  EXP_W-1:0] plane_exp;

  // per-entry limits
  logic            [    ENTRIES-1:0]              is_noise;
  logic                                           is_dual;
  logic                                           is_full;
  logic                                           two_channels;
  logic                                           channel_pilot;
  logic            [    ENTRIES-1:0][COUNT_W-1:0] forward_total;
  logic            [            1:0]              replica_total;
  logic            [    ENTRIES-1:0][COUNT_W-1:0] pending;
  logic            [    ENTRIES-1:0][COUNT_W-1:0] unfed;
  logic            [      COUNT_W:0]              ahead;
  logic            [      COUNT_W:0]              commands_unfed;

  // choice
  pick_e                                          pick;
  logic                                           forward_slot;
  logic                                           forward_any;
  logic                                           command_slot;
  logic                                           command_any;
  logic                                           inverse_pilot;
  logic                                           inverse_final;
  logic                                           inverse_first;
  logic                                           inverse_header;
  logic            [    SHIFT_W-1:0]              product_shift;
  logic            [      EXP_W-1:0]              input_exp;
  logic            [      EXP_W-1:0]              output_exp;
  logic            [PLANE_IDX_W-1:0]              inverse_plane;
  sbk_frame_kind_e                                replica_kind;
  logic                                           launch;
  logic                                           accept;
  logic                                           accept_any;
  logic                                           accept_same;
  logic                                           command_load;

  sbk_feed_frame_t                                next_feed;
  sbk_out_frame_t                                 next_out;

  // ===========================================================================
  // Entry bookkeeping
  // ===========================================================================

  // only entry 0 can owe replica frames or issue inverse frames
  assign is_dual       = (entry[0].cmd.mode == MODE_DUAL) && !entry[0].cmd.tag.noise;
  assign is_full       = (entry[0].cmd.mode == MODE_FULL) && !entry[0].cmd.tag.noise;
  assign two_channels  = is_dual || (is_full && entry[0].cmd.both);
  assign channel_pilot = single_pilot(entry[0].cmd.mode, entry[0].cmd.channel);

  always_comb begin
    if (is_noise[0]) replica_total = 2'd1;
    else if (!entry[0].cmd.new_job) replica_total = 2'd0;
    else replica_total = two_channels ? 2'd2 : 2'd1;
  end

  always_comb begin
    ahead          = '0;
    commands_unfed = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      is_noise[e]      = entry[e].cmd.tag.noise;
      if (is_noise[e]) forward_total[e] = COUNT_W'(1);
      else if (entry[e].cmd.mode == MODE_FULL) forward_total[e] = COUNT_W'(entry[e].cmd.blocks);
      else forward_total[e] = COUNT_W'(entry[e].cmd.k);
      pending[e]       = entry[e].forwards - entry[e].inverses;
      unfed[e]         = entry[e].commands - entry[e].forwards;
      if (entry[e].valid) begin
        ahead          = ahead + (COUNT_W + 1)'(pending[e]);
        commands_unfed = commands_unfed + (COUNT_W + 1)'(unfed[e]);
      end
    end
  end

  // The forward pointer runs across the two entries, so the next bin's first
  // blocks are issued while the current bin still has inverse frames.
  always_comb begin
    forward_any  = 1'b1;
    forward_slot = 1'b0;
    if (entry[0].valid && (entry[0].forwards != forward_total[0])) begin
      forward_slot = 1'b0;
    end else if (entry[1].valid && (entry[1].forwards != forward_total[1])) begin
      forward_slot = 1'b1;
    end else begin
      forward_any = 1'b0;
    end

    command_any  = 1'b1;
    command_slot = 1'b0;
    if (entry[0].valid && (entry[0].commands != forward_total[0])) begin
      command_slot = 1'b0;
    end else if (entry[1].valid && (entry[1].commands != forward_total[1])) begin
      command_slot = 1'b1;
    end else begin
      command_any = 1'b0;
    end
  end

  // ===========================================================================
  // Next frame
  // ===========================================================================

  always_comb begin
    logic [BL_W:0] length_sum;
    logic          code_half;
    logic          signal_ready;

    // replica kind of entry 0
    if (is_noise[0]) replica_kind = FRAME_NOISE_CODE;
    else if (entry[0].replicas != 2'd0) replica_kind = FRAME_REPLICA_P;
    else if (!two_channels && channel_pilot) replica_kind = FRAME_REPLICA_P;
    else replica_kind = FRAME_REPLICA_D;

    // inverse frame of entry 0
    if (is_noise[0]) inverse_pilot = 1'b0;
    else if (two_channels) inverse_pilot = entry[0].pilot_next;
    else inverse_pilot = channel_pilot;

    inverse_final = (entry[0].inverses == forward_total[0] - 1'b1)
                 && (!two_channels || entry[0].pilot_next);
    inverse_first = (entry[0].inverses == '0) && !entry[0].pilot_next;

    // A full-code-space bin sends its header before its first write, because
    // the combiner must know the mode before block 0 arrives.
    inverse_header = is_full ? inverse_first : inverse_final;

    if (is_noise[0]) inverse_plane = '0;
    else if (is_dual && inverse_pilot) begin
      inverse_plane = PLANE_IDX_W'(PLANE_PILOT) + PLANE_IDX_W'(entry[0].inverses);
    end else begin
      inverse_plane = PLANE_IDX_W'(entry[0].inverses);
    end

    // product shift and exponents
    code_half = inverse_pilot;
    length_sum    = (BL_W + 1)'(spec_length[inverse_buffer])
                  + (BL_W + 1)'(spec_length[{1'b1, code_half}]) + 1'b1;
    product_shift = (length_sum > (BL_W + 1)'(16)) ? SHIFT_W'(length_sum - 16) : '0;
    input_exp     = spec_exponent[inverse_buffer] + spec_exponent[{1'b1, code_half}]
                  + EXP_W'(product_shift);
    output_exp = input_exp + (entry[0].cmd.safe ? EXP_W'(SCALE_SAFE) : EXP_W'(SCALE_INV));

    signal_ready = signal_full[inverse_buffer] && code_full[code_half];

    // Replicas of a new job come first, then forward frames while fewer than
    // two await their inverse, then inverse frames.
    pick = PICK_NONE;
    if (entry[0].valid && (entry[0].replicas != replica_total)) begin
      pick = PICK_REPLICA;
    end else if (forward_any && (ahead < (COUNT_W + 1)'(2))
                 && (entry[forward_slot].commands != entry[forward_slot].forwards)) begin
      pick = PICK_FORWARD;
    end else if (entry[0].valid && (entry[0].inverses != entry[0].forwards) && signal_ready
                 && !(inverse_header && hdr_valid)) begin
      pick = PICK_INVERSE;
    end
  end

  assign launch = (state == ST_IDLE) && (pick != PICK_NONE) && !kill.valid && !out_full;

  // ===========================================================================
  // Frame descriptions
  // ===========================================================================

  always_comb begin
    sbk_tag_t               chosen_tag;
    logic                   chosen_safe;
    logic                   chosen_parity;
    logic                   chosen_started;
    logic     [PHASE_W-1:0] chosen_w0;
    logic     [        3:0] chosen_log2_w;
    logic                   slot;
    slot                    = (pick == PICK_FORWARD) && forward_slot;
    chosen_tag              = entry[slot].cmd.tag;
    chosen_safe             = entry[slot].cmd.safe;
    chosen_parity           = entry[slot].parity;
    chosen_started          = entry[slot].started;
    if (entry[slot].cmd.mode == MODE_FULL) begin
      chosen_w0     = '0;
      chosen_log2_w = 4'(LOG2_NP);
    end else begin
      chosen_w0     = entry[slot].cmd.w0;
      chosen_log2_w = entry[slot].cmd.log2_w;
    end

    next_feed               = '0;
    next_feed.hdr.tag       = chosen_tag;
    next_feed.signal_buffer = inverse_buffer;
    next_feed.pilot         = inverse_pilot;
    next_feed.shift         = product_shift;

    next_out                = '0;
    next_out.tag            = chosen_tag;
    next_out.parity         = chosen_parity;
    next_out.safe           = chosen_safe;
    next_out.slot_first     = !chosen_started;
    next_out.w0             = chosen_w0;
    next_out.log2_w         = chosen_log2_w;

    case (pick)
      PICK_REPLICA: begin
        next_feed.source    = SOURCE_REPLICA;
        next_feed.hdr.kind  = replica_kind;
        next_feed.hdr.sched = SCHED_SAFE;
        case (replica_kind)
          FRAME_NOISE_CODE: next_feed.chip_base = set_row(entry[0].cmd.noise_set);
          FRAME_REPLICA_P:  next_feed.chip_base = set_row(entry[0].cmd.pilot_set);
          default:          next_feed.chip_base = set_row(entry[0].cmd.data_set);
        endcase
      end
      PICK_FORWARD: begin
        next_feed.source        = SOURCE_WIPE;
        next_feed.hdr.kind      = FRAME_SIGNAL;
        next_feed.hdr.block     = K_W'(entry[forward_slot].forwards);
        next_feed.hdr.sched     = chosen_safe ? SCHED_SAFE : SCHED_FWD_NOMINAL;
        next_feed.signal_buffer = forward_buffer;
        next_out.signal_buffer  = forward_buffer;
      end
      default: begin
        next_feed.source       = SOURCE_PRODUCT;
        next_feed.hdr.kind     = inverse_pilot ? FRAME_INV_P : FRAME_INV_D;
        next_feed.hdr.block    = K_W'(entry[0].inverses);
        next_feed.hdr.inverse  = 1'b1;
        next_feed.hdr.sched    = chosen_safe ? SCHED_SAFE : SCHED_INV_NOMINAL;
        next_feed.hdr.exponent = input_exp;
        next_out.signal_buffer = inverse_buffer;
        next_out.plane         = inverse_plane;
        next_out.block         = K_W'(entry[0].inverses);
        next_out.full          = is_full;
        next_out.final_frame   = inverse_final;
        next_out.header_frame  = inverse_header;
      end
    endcase
    next_out.kind = next_feed.hdr.kind;
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      feed_frame <= next_feed;
      out_frame  <= next_out;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      feed_start <= 1'b0;
      out_push   <= 1'b0;
    end else begin
      feed_start <= launch;
      out_push   <= launch;
      case (state)
        ST_IDLE:   if (launch) state <= ST_LAUNCH;
        ST_LAUNCH: state <= ST_FEED;
        default:   if (!feed_busy) state <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Slot intake
  // ===========================================================================

  // A new job or noise pass waits until the running slot has issued every
  // frame. The next bin of the same job enters once the forward frames of
  // the running bin are all issued.
  assign accept_any = !entry[0].valid;
  assign accept_same = entry[0].valid && !entry[1].valid && !is_noise[0]
                    && (entry[0].replicas == replica_total)
                    && (entry[0].forwards == forward_total[0])
                    && !slots.cmd.new_job && !slots.cmd.tag.noise
                    && (slots.cmd.tag.ctx == entry[0].cmd.tag.ctx)
                    && (slots.cmd.tag.job == entry[0].cmd.tag.job);

  assign slots.ready = rst_n && !kill.valid && !launch && (accept_any || accept_same);
  assign accept = slots.valid && slots.ready;

  assign slots.busy    = entry[0].valid;
  assign slots.waiting = entry[1].valid;

  // ===========================================================================
  // Block commands
  // ===========================================================================

  assign command_load = (!blocks.valid || blocks.ready) && command_any && !kill.valid
                     && (commands_unfed < (COUNT_W + 1)'(2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks.valid <= 1'b0;
    end else if (!blocks.valid || blocks.ready) begin
      blocks.valid <= command_load;
    end
  end

  always_ff @(posedge clk) begin
    if (command_load) begin
      blocks.cmd.tag     <= entry[command_slot].cmd.tag;
      blocks.cmd.block   <= K_W'(entry[command_slot].commands);
      blocks.cmd.carrier <= entry[command_slot].cmd.carrier;
      blocks.cmd.rate    <= entry[command_slot].cmd.rate;
      blocks.cmd.start   <= entry[command_slot].cmd.start;
      blocks.cmd.source  <= entry[command_slot].cmd.source;
      blocks.cmd.base    <= entry[command_slot].cmd.base;
    end
  end

  // ===========================================================================
  // Entries, buffers and counts
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry          <= '0;
      slot_parity    <= 1'b0;
      signal_full    <= '0;
      code_full      <= '0;
      forward_buffer <= 1'b0;
      inverse_buffer <= 1'b0;
    end else begin
      entry_t [ENTRIES-1:0] next;
      logic   [        1:0] next_signal_full;
      logic   [        1:0] next_code_full;
      next             = entry;
      next_signal_full = signal_full | spec_written[1:0];
      next_code_full   = code_full | spec_written[3:2];

      if (kill.valid) begin
        logic [ENTRIES-1:0] hit;
        logic [COUNT_W-1:0] survivors_ahead;
        for (int e = 0; e < ENTRIES; e++) begin
          hit[e] = entry[e].valid && kill_hits(kill.tag, kill.whole_job, entry[e].cmd.tag);
        end
        if (hit[0]) begin
          next[0] = hit[1] ? '0 : entry[1];
          next[1] = '0;
        end else if (hit[1]) begin
          next[1] = '0;
        end
        survivors_ahead = '0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (next[e].valid)
            survivors_ahead = survivors_ahead + (next[e].forwards - next[e].inverses);
        end
        // Forward frames of killed work never fill their buffer, so the
        // forward pointer returns to the first buffer not awaiting an inverse.
        forward_buffer <= inverse_buffer ^ survivors_ahead[0];
      end else begin
        if (command_load) next[command_slot].commands = entry[command_slot].commands + 1'b1;

        if (launch) begin
          case (pick)
            PICK_REPLICA: begin
              next[0].replicas = entry[0].replicas + 1'b1;
              next[0].started = 1'b1;
              next_code_full[(replica_kind==FRAME_REPLICA_P)?1 : 0] = 1'b0;
            end
            PICK_FORWARD: begin
              next[forward_slot].forwards = entry[forward_slot].forwards + 1'b1;
              next[forward_slot].started = 1'b1;
              next_signal_full[forward_buffer] = 1'b0;
              forward_buffer <= !forward_buffer;
            end
            default: begin
              if (two_channels && !entry[0].pilot_next) begin
                next[0].pilot_next = 1'b1;
              end else begin
                next[0].pilot_next = 1'b0;
                next[0].inverses = entry[0].inverses + 1'b1;
                next_signal_full[inverse_buffer] = 1'b0;
                inverse_buffer <= !inverse_buffer;
              end
            end
          endcase
        end

        // retire a slot once its last inverse frame is issued
        if (next[0].valid && (next[0].inverses == forward_total[0])
            && (next[0].replicas == replica_total)) begin
          next[0] = next[1];
          next[1] = '0;
        end

        if (accept) begin
          entry_t fresh;
          fresh        = '0;
          fresh.valid  = 1'b1;
          fresh.cmd    = slots.cmd;
          fresh.parity = slot_parity;
          if (!next[0].valid) next[0] = fresh;
          else next[1] = fresh;
          slot_parity <= !slot_parity;
        end
      end

      entry       <= next;
      signal_full <= next_signal_full;
      code_full   <= next_code_full;
    end
  end

  // ===========================================================================
  // Bin header
  // ===========================================================================

  assign data_set  = entry[0].cmd.data_set;
  assign pilot_set = entry[0].cmd.pilot_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_exp <= '0;
    end else if (kill.valid && entry[0].valid && kill_hits(
            kill.tag, kill.whole_job, entry[0].cmd.tag
        )) begin
      plane_exp <= '0;
    end else if (launch && (pick == PICK_INVERSE)) begin
      plane_exp[inverse_plane] <= output_exp;
      if (inverse_final) plane_exp <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
      hdr_load  <= 1'b0;
    end else begin
      hdr_load <= launch && (pick == PICK_INVERSE) && inverse_header;
      if (launch && (pick == PICK_INVERSE) && inverse_header) begin
        hdr_valid <= 1'b1;
      end else if (hdr_ready) begin
        hdr_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch && (pick == PICK_INVERSE) && inverse_header) begin
      hdr.tag        <= entry[0].cmd.tag;
      hdr.mode       <= entry[0].cmd.mode;
      hdr.channel    <= channel_pilot;
      hdr.k          <= entry[0].cmd.k;
      hdr.blocks     <= entry[0].cmd.blocks;
      hdr.both       <= entry[0].cmd.both;
      hdr.log2_w     <= next_out.log2_w;
      hdr.w0         <= next_out.w0;
      hdr.data_len   <= data_len;
      hdr.pilot_len  <= pilot_len;
      hdr.data_code  <= data_code;
      hdr.pilot_code <= pilot_code;
      for (int p = 0; p < PLANES; p++) begin
        hdr.plane_exp[p] <= (PLANE_IDX_W'(p) == inverse_plane) ? output_exp : plane_exp[p];
      end
    end
  end

endmodule
