// =============================================================================
// sbk_comb_setup.sv : per-bin shifts, window minorities and counts
// =============================================================================

module sbk_comb_setup
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  logic          start,
  input  sbk_bin_hdr_t  hdr,
  output logic          busy,
  output logic          done,
  output sbk_comb_bin_t bin_setup
);

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_EXPONENT,
    SETUP_SHIFT,
    SETUP_LEAD,
    SETUP_WINDOW,
    SETUP_TOTAL
  } setup_state_e;

  localparam int TALLY_W = 6;
  localparam int SUM_W = 16;
  localparam int DIFF_W = EXP_W + 1;
  localparam int PICK_SHIFT = $clog2(SQ_LANES);

  setup_state_e                    state;
  sbk_bin_hdr_t                    hdr_q;
  logic                            dual;
  logic                            data_only;
  logic                            table_mode;
  logic         [   SEC_LEN_W-1:0] lanes;
  logic         [ PLANE_IDX_W-1:0] plane;
  logic         [       EXP_W-1:0] exp_max;
  logic         [   SEC_LEN_W-1:0] step;
  logic         [   SEC_LEN_W-1:0] data_pos;
  code_vec_t                       lead;
  code_vec_t                       trail;
  code_vec_t                       upper;
  code_vec_t                       data_lead;
  logic         [   SEC_LEN_W-1:0] upper_pos;
  logic                            data_split;
  logic         [ SECONDARY_W-1:0] upper_onehot;
  logic         [   ACC_LANES-1:0] past_onehot;
  logic                            upper_past;
  code_vec_t                       data_rot;
  logic         [     TALLY_W-1:0] minus_count;
  logic         [       SUM_W-1:0] minority_sum;
  logic         [       SUM_W-1:0] cross_count;
  logic         [       SUM_W-1:0] data_accesses;
  logic         [       SUM_W-1:0] phase_hypotheses;
  logic         [       SUM_W-1:0] phase_accesses;

  logic                            plane_used;
  logic         [       EXP_W-1:0] plane_exp;
  logic signed  [      DIFF_W-1:0] exp_diff;
  logic         [     TALLY_W-1:0] plus_count;
  logic         [     TALLY_W-1:0] minority;
  logic         [ SECONDARY_W-1:0] step_onehot;
  logic         [     SEC_LEN_W:0] cross_end;
  logic                            unused_header;
  logic         [         K_W-1:0] table_steps;
  logic         [         K_W-1:0] pilot_half;
  logic         [         K_W-1:0] steps;
  logic         [      PICK_W-1:0] table_picks;
  logic         [TABLE_BLOCKS-2:0] table_mask;

  function automatic code_vec_t place_bit(input code_vec_t vector, input code_vec_t onehot,
                                          input logic value);
    return (vector & ~onehot) | (onehot & {SECONDARY_W{value}});
  endfunction

  // ===========================================================================
  // Plane under test
  // ===========================================================================

  // The codes are rotated from the incoming header, and the channel bit is not used.
  assign unused_header = ^{hdr_q.data_code, hdr_q.channel, hdr_q.blocks, hdr_q.both};

  assign dual          = (hdr_q.mode == MODE_DUAL);
  assign data_only     = (hdr_q.mode == MODE_DATA);
  assign table_mode    = (hdr_q.mode == MODE_EXHAUSTIVE);

  // data mode puts its data alignments in the lanes
  assign lanes         = data_only ? hdr_q.data_len : hdr_q.pilot_len;
  always_comb begin
    plane_exp = '0;
    for (int p = 0; p < PLANES; p++) begin
      if (plane == PLANE_IDX_W'(p)) plane_exp = hdr_q.plane_exp[p];
    end
  end
  assign exp_diff = DIFF_W'(exp_max) - DIFF_W'(plane_exp);

  always_comb begin
    if (dual) begin
      plane_used = (plane < hdr_q.k)
                 || ((plane >= PLANE_IDX_W'(HALF_PLANES))
                     && (plane < PLANE_IDX_W'(HALF_PLANES) + hdr_q.k));
    end else begin
      plane_used = (plane < hdr_q.k);
    end
  end

  // ===========================================================================
  // Window counts
  // ===========================================================================

  assign plus_count  = TALLY_W'(hdr_q.k) - minus_count;
  assign minority    = (minus_count > plus_count) ? plus_count : minus_count;
  assign step_onehot = SECONDARY_W'(1) << step;
  assign cross_end   = (SEC_LEN_W + 1)'(data_pos) + (SEC_LEN_W + 1)'(hdr_q.k) - 1'b1;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SETUP_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        SETUP_IDLE: begin
          if (start) state <= hdr.tag.noise ? SETUP_TOTAL : SETUP_EXPONENT;
        end
        SETUP_EXPONENT: begin
          if (plane == PLANE_IDX_W'(PLANES - 1)) state <= SETUP_SHIFT;
        end
        SETUP_SHIFT: begin
          if (plane == PLANE_IDX_W'(PLANES - 1)) state <= table_mode ? SETUP_TOTAL : SETUP_LEAD;
        end
        SETUP_LEAD: begin
          if (step == SEC_LEN_W'(hdr_q.k) - 1'b1) state <= SETUP_WINDOW;
        end
        SETUP_WINDOW: begin
          if (step == lanes - 1'b1) state <= SETUP_TOTAL;
        end
        SETUP_TOTAL: begin
          state <= SETUP_IDLE;
          done  <= 1'b1;
        end
        default: state <= SETUP_IDLE;
      endcase
    end
  end

  assign busy = (state != SETUP_IDLE);

  // ===========================================================================
  // Datapath
  // ===========================================================================

  always_ff @(posedge clk) begin
    case (state)
      SETUP_IDLE: begin
        hdr_q         <= hdr;
        plane         <= '0;
        step          <= '0;
        data_pos      <= '0;
        exp_max       <= '0;
        minus_count   <= '0;
        minority_sum  <= '0;
        cross_count   <= '0;
        data_accesses <= '0;
        lead          <= hdr.pilot_code;
        trail         <= hdr.pilot_code;
        data_rot      <= hdr.data_code;
        data_lead     <= hdr.data_code;
      end

      // largest exponent in use
      SETUP_EXPONENT: begin
        if (plane_used && (plane_exp > exp_max)) exp_max <= plane_exp;
        plane <= (plane == PLANE_IDX_W'(PLANES - 1)) ? '0 : plane + 1'b1;
      end

      // alignment shifts
      SETUP_SHIFT: begin
        if (!plane_used) bin_setup.shift[plane] <= '0;
        else if (exp_diff > DIFF_W'(SHIFT_MAX)) bin_setup.shift[plane] <= SHIFT_W'(SHIFT_MAX);
        else bin_setup.shift[plane] <= SHIFT_W'(exp_diff);
        plane <= plane + 1'b1;
      end

      // lead pointer K chips ahead
      SETUP_LEAD: begin
        minus_count   <= minus_count + TALLY_W'(lead[0]);
        lead          <= rotate_code(lead, hdr_q.pilot_len);
        data_accesses <= data_accesses + SUM_W'(hdr_q.data_len);
        data_lead     <= rotate_code(data_lead, hdr_q.data_len);
        if (step == SEC_LEN_W'(pilot_half) - 1'b1) begin
          upper <= data_only ? rotate_code(
              data_lead, hdr_q.data_len
          ) : rotate_code(
              lead, hdr_q.pilot_len
          );
          upper_pos <= SEC_LEN_W'(pilot_half);
        end
        step <= (step == SEC_LEN_W'(hdr_q.k) - 1'b1) ? '0 : step + 1'b1;
      end

      // one alignment a cycle
      SETUP_WINDOW: begin
        bin_setup.flip <= place_bit(
            bin_setup.flip, step_onehot, !data_only && (minus_count > plus_count)
        );
        bin_setup.data_code <= place_bit(bin_setup.data_code, step_onehot, data_rot[0]);
        bin_setup.data_start <= place_bit(bin_setup.data_start, step_onehot, data_pos == '0);

        // upper half of a split data bin, alignment d in lane HALF_LANES + d
        if (data_split) begin
          bin_setup.data_code <= place_bit(
              place_bit(bin_setup.data_code, step_onehot, data_rot[0]), upper_onehot, upper[0]
          );
          bin_setup.data_start <= place_bit(
              place_bit(
                  bin_setup.data_start, step_onehot, data_pos == '0
              ),
              upper_onehot,
              upper_pos == '0
          );
          bin_setup.past <= (bin_setup.past & ~past_onehot)
              | (past_onehot & {ACC_LANES{upper_past}});
          upper <= rotate_code(upper, hdr_q.data_len);
          upper_pos <= (upper_pos == hdr_q.data_len - 1'b1) ? '0 : upper_pos + 1'b1;
        end
        minority_sum <= minority_sum + SUM_W'(minority);
        if (cross_end >= (SEC_LEN_W + 1)'(hdr_q.data_len)) cross_count <= cross_count + 1'b1;
        minus_count <= minus_count - TALLY_W'(trail[0]) + TALLY_W'(lead[0]);
        lead        <= rotate_code(lead, hdr_q.pilot_len);
        trail       <= rotate_code(trail, hdr_q.pilot_len);
        data_rot    <= rotate_code(data_rot, hdr_q.data_len);
        data_pos    <= (data_pos == hdr_q.data_len - 1'b1) ? '0 : data_pos + 1'b1;
        step        <= step + 1'b1;
      end

      // context for the bin
      SETUP_TOTAL: begin
        bin_setup.tag        <= hdr_q.tag;
        bin_setup.mode       <= hdr_q.mode;
        bin_setup.k          <= hdr_q.k;
        bin_setup.steps      <= steps;
        bin_setup.data_split <= data_split;
        if (hdr_q.mode == MODE_PILOT) bin_setup.data_code <= upper;
        bin_setup.table_picks <= table_picks;
        bin_setup.table_mask  <= table_mask;
        bin_setup.log2_w      <= hdr_q.log2_w;
        bin_setup.w0          <= hdr_q.w0;
        bin_setup.np          <= table_mode ? SEC_LEN_W'(ACC_LANES) : lanes;
        bin_setup.last_round  <= table_mode ? '0 : ROUND_W'((lanes - 1'b1) >> $clog2(ACC_LANES));
        bin_setup.pilot_code  <= hdr_q.pilot_code;
        bin_setup.hypotheses  <= COUNT_W'(phase_hypotheses) << hdr_q.log2_w;
        bin_setup.accesses    <= COUNT_W'(phase_accesses) << hdr_q.log2_w;
        if (hdr_q.tag.noise) begin
          bin_setup.exp_base <= (EXP_BASE_W'(hdr_q.plane_exp[0]) <<< 1) -
              EXP_BASE_W'(LOG2_NP) + EXP_BASE_W'(FLOAT_OFFSET);
        end else begin
          bin_setup.exp_base <= (EXP_BASE_W'(exp_max) <<< 1) + EXP_BASE_W'(FLOAT_OFFSET);
        end
        for (int p = 0; p < PLANES; p++) begin
          if (dual) begin
            bin_setup.plane_mask[p] <= (p < int'(hdr_q.k))
                               || ((p >= HALF_PLANES) && (p < HALF_PLANES + int'(hdr_q.k)));
          end else begin
            bin_setup.plane_mask[p] <= (p < int'(hdr_q.k));
          end
        end
      end

      default: ;
    endcase
  end

  // ===========================================================================
  // Bin figures
  // ===========================================================================

  always_comb begin
    case (hdr_q.mode)
      MODE_DUAL: begin
        phase_hypotheses = (SUM_W'(hdr_q.pilot_len) << 1) + (cross_count << 1);
        phase_accesses   = SUM_W'(hdr_q.k) + minority_sum + data_accesses;
      end
      MODE_DATA: begin
        phase_hypotheses = SUM_W'(hdr_q.data_len) + cross_count;
        phase_accesses   = data_accesses;
      end
      MODE_EXHAUSTIVE: begin
        phase_hypotheses = SUM_W'(1) << (hdr_q.k - 1'b1);
        phase_accesses   = SUM_W'(hdr_q.k);
      end
      default: begin
        phase_hypotheses = SUM_W'(hdr_q.pilot_len);
        phase_accesses   = SUM_W'(hdr_q.k) + minority_sum;
      end
    endcase
  end

  // ===========================================================================
  // Stage 1 cycles a round
  // ===========================================================================

  // Pilot mode runs the upper half of the blocks in the data accumulators,
  // and the data code field carries the pilot code advanced by pilot_half.
  // A data bin of at most HALF_LANES alignments runs its upper half in the
  // upper lanes, with the data code advanced by pilot_half there.
  assign pilot_half = (hdr_q.k + 1'b1) >> 1;
  assign data_split = data_only && (hdr_q.k > 1) && (hdr_q.data_len <= SEC_LEN_W'(HALF_LANES));
  assign upper_onehot = SECONDARY_W'(1) << (HALF_LANES + int'(step));
  assign past_onehot = ACC_LANES'(upper_onehot);
  assign upper_past   = (SEC_LEN_W + 1)'(step) + (SEC_LEN_W + 1)'(pilot_half)
                     >= (SEC_LEN_W + 1)'(hdr_q.data_len);

  always_comb begin
    case (hdr_q.mode)
      MODE_PILOT:      steps = pilot_half;
      MODE_DATA:       steps = data_split ? pilot_half : hdr_q.k;
      MODE_EXHAUSTIVE: steps = table_steps;
      default:         steps = hdr_q.k;
    endcase
  end

  // ===========================================================================
  // Exhaustive tables
  // ===========================================================================

  // Table A holds the signs of R_1 to R_4 and table B those of R_6 to R_9
  // with R_5 positive. A sign pattern with R_5 negative takes the negated B
  // entry of the complemented pattern, whose index is the B index XOR
  // table_mask.
  always_comb begin
    if (hdr_q.k > K_W'(TABLE_BLOCKS)) begin
      table_steps = K_W'(TABLE_BLOCKS);
      table_mask  = (TABLE_BLOCKS - 1)'((1 << (hdr_q.k - K_W'(TABLE_BLOCKS + 1))) - 1);
    end else begin
      table_steps = hdr_q.k;
      table_mask  = '0;
    end
    if (hdr_q.k > K_W'(PICK_SHIFT + 1)) begin
      table_picks = PICK_W'(1) << (hdr_q.k - K_W'(PICK_SHIFT + 1));
    end else begin
      table_picks = PICK_W'(1);
    end
  end

endmodule
