// =============================================================================
// sbk_sched_check.sv : descriptor decode and submission checks
// =============================================================================

module sbk_sched_check
  import sbk_pkg::*;
#(
    parameter bit RECEIVER  = 1'b1,
    parameter int DESC_USED = 12
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic            [    CTX_W-1:0]                ctx,
    input  logic            [DESC_USED-1:0][         31:0] words,
    input  sbk_ctx_cfg_t    [      CTX-1:0]                cfg,
    input  logic            [CODE_SETS-1:0][SEC_LEN_W-1:0] secondary_length,
    input  sbk_slot_state_e [          1:0]                slot_state,
    input  logic            [          1:0][    CTX_W-1:0] slot_owner,
    input  logic                                           slot_joined,
    output logic                                           finish,
    output sbk_submit_e                                    status,
    output sbk_desc_t                                      desc,
    output logic            [CODE_SETS-1:0]                named_sets,
    output logic            [          1:0]                named_slots
);

  localparam int STEPS = 11;
  localparam int SHIFT = RATE_FRAC_W - LOG2_NP;
  localparam int HALF_W = RATE_W / 2;
  localparam int BINS_PROD_W = BIN_W + HALF_W;
  localparam int SCALE_W = K_W + 1;
  localparam int SCALE_PROD_W = SCALE_W + HALF_W;
  localparam int SPAN_W = SCALE_W + RATE_W + 1;
  localparam int NEED_W = SPAN_W;
  localparam int DUAL_K_MAX = 10;
  localparam int PILOT_K_MAX = 20;
  localparam int DATA_K_MAX = 20;
  localparam int EXHAUSTIVE_K_MAX = 10;
  localparam int LOW_W = SNAP_IDX_W;
  localparam int HIGH_W = AXI_ADDR_W - LOW_W;
  localparam int INDEX_W = $clog2(SEC_LEN_W);
  localparam int DIVIDEND_W = 1 << INDEX_W;

  // ===========================================================================
  // Descriptor word decode
  // ===========================================================================

  sbk_desc_t decoded;

  always_comb begin
    decoded           = '0;
    decoded.mode      = sbk_mode_e'(words[0][2:0]);
    decoded.channel   = words[0][3];
    decoded.k         = words[0][8:4];
    decoded.log2_w    = words[0][12:9];
    decoded.bin_count = words[0][23:16];
    decoded.blocks    = words[0][28:24];
    decoded.both      = words[0][29];
    decoded.data_set  = words[1][3:0];
    decoded.pilot_set = words[1][7:4];
    decoded.noise_set = words[1][11:8];
    decoded.w0        = words[2][PHASE_W-1:0];
    decoded.f0        = words[3];
    decoded.df        = words[4];
    decoded.r0        = words[5];
    decoded.dr        = words[6];
    decoded.start     = words[7][SNAP_IDX_W-1:0];
    decoded.threshold = words[9][THRESH_W-1:0];
    if (RECEIVER) begin
      decoded.source = sbk_source_e'(words[1][13:12]);
      decoded.length = (decoded.source == SOURCE_JOINED) ? SNAP_IDX_W'(2 * SLOT_SAMPLES)
                                                         : SNAP_IDX_W'(SLOT_SAMPLES);
    end else begin
      decoded.length = words[8][SNAP_IDX_W-1:0];
      decoded.base   = {words[11][7:0], words[10]};
    end
  end

  // ===========================================================================
  // Step sequence
  // ===========================================================================

  logic [STEPS-1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n) step <= '0;
    else step <= {step[STEPS-2:0], start};
  end

  assign finish = step[STEPS-1];

  // ===========================================================================
  // Captured descriptor and code lengths
  // ===========================================================================

  logic [    CTX_W-1:0] check_ctx;
  logic [CODE_SETS-1:0] part_sets;
  logic [          1:0] part_slots;
  logic [AXI_ADDR_W-1:PAGE_W] part_first;
  logic [AXI_ADDR_W-1:PAGE_W] part_last;
  logic [SEC_LEN_W-1:0] data_length;
  logic [SEC_LEN_W-1:0] pilot_length;
  logic [SEC_LEN_W-1:0] noise_length;

  always_ff @(posedge clk) begin
    if (start) begin
      desc      <= decoded;
      check_ctx <= ctx;
      part_sets  <= cfg[ctx].code_sets;
      part_slots <= cfg[ctx].slots;
      part_first <= cfg[ctx].window_first;
      part_last  <= cfg[ctx].window_last;
    end
  end

  always_ff @(posedge clk) begin
    if (step[0]) begin
      data_length  <= secondary_length[desc.data_set];
      pilot_length <= secondary_length[desc.pilot_set];
      noise_length <= secondary_length[desc.noise_set];
    end
  end

  // ===========================================================================
  // Last rate word, r0 + (bins - 1) dr
  // ===========================================================================

  logic [      BIN_W-1:0] bins_less;
  logic [BINS_PROD_W-1:0] bins_low;
  logic [     HALF_W-1:0] bins_high;
  logic [     RATE_W-1:0] rate_step;
  logic [     RATE_W-1:0] rate_last;
  logic [     RATE_W-1:0] rate_max;
  logic                   rate_ok;
  logic [   SNAP_IDX_W:0] start_plus;

  // Zero bins are refused later, so they take the first bin's rate here
  assign bins_less = (desc.bin_count == '0) ? '0 : desc.bin_count - BIN_W'(1);

  always_ff @(posedge clk) begin
    if (step[0]) begin
      bins_low   <= bins_less * desc.dr[HALF_W-1:0];
      bins_high  <= bins_less * desc.dr[RATE_W-1:HALF_W];
      start_plus <= {1'b0, desc.start} + (SNAP_IDX_W + 1)'(2);
    end
    if (step[1]) begin
      rate_step <= {bins_high + HALF_W'(bins_low[BINS_PROD_W-1:HALF_W]), bins_low[HALF_W-1:0]};
    end
    if (step[2]) rate_last <= desc.r0 + rate_step;
    if (step[3]) begin
      rate_max <= (rate_last > desc.r0) ? rate_last : desc.r0;
      rate_ok <= desc.r0[RATE_W-1:RATE_FRAC_W] == 2'b01 && rate_last[RATE_W-1:RATE_FRAC_W] == 2'b01;
    end
  end

  // ===========================================================================
  // Snapshot span, (((K + 1) N_P - 1) r_max) >> 30
  // ===========================================================================

  // With X = (K + 1) r_max split at bit SHIFT, the span is X >> SHIFT less
  // r_max[31:30] and the borrow out of the low 30 bits.
  logic [     SCALE_W-1:0] blocks_plus;
  logic [SCALE_PROD_W-1:0] scale_low;
  logic [SCALE_PROD_W-1:0] scale_high;
  logic [      SPAN_W-1:0] scaled;
  logic [      SPAN_W-1:0] scaled_high;
  logic                    borrow;
  logic [      SPAN_W-1:0] span;
  logic [      NEED_W-1:0] need;

  // The full-code-space mode reads B blocks in place of K
  assign blocks_plus = {1'b0, (desc.mode == MODE_FULL) ? desc.blocks : desc.k} + SCALE_W'(1);

  always_ff @(posedge clk) begin
    if (step[4]) begin
      scale_low  <= blocks_plus * rate_max[HALF_W-1:0];
      scale_high <= blocks_plus * rate_max[RATE_W-1:HALF_W];
    end
    if (step[5]) begin
      scaled <= {
        (SPAN_W - HALF_W)'(scale_high) + (SPAN_W - HALF_W)'(scale_low[SCALE_PROD_W-1:HALF_W]),
        scale_low[HALF_W-1:0]
      };
    end
    if (step[6]) begin
      scaled_high <= scaled >> SHIFT;
      borrow      <= rate_max[RATE_FRAC_W-1:0] > {scaled[SHIFT-1:0], LOG2_NP'(0)};
    end
    if (step[7]) begin
      span <= scaled_high - SPAN_W'(rate_max[RATE_W-1:RATE_FRAC_W]) - SPAN_W'(borrow);
    end
    if (step[8]) need <= span + NEED_W'(start_plus);
  end

  // ===========================================================================
  // N_p modulo N_d by restoring division
  // ===========================================================================

  logic [   SEC_LEN_W:0] remainder;
  logic [   SEC_LEN_W:0] remainder_shifted;
  logic [   INDEX_W-1:0] bit_index;
  logic [DIVIDEND_W-1:0] dividend;

  assign dividend          = DIVIDEND_W'(pilot_length);
  assign remainder_shifted = {remainder[SEC_LEN_W-1:0], dividend[bit_index]};

  always_ff @(posedge clk) begin
    if (step[1]) begin
      remainder <= '0;
      bit_index <= INDEX_W'(SEC_LEN_W - 1);
    end else if (|step[8:2]) begin
      bit_index <= bit_index - 1'b1;
      if (remainder_shifted >= {1'b0, data_length}) begin
        remainder <= remainder_shifted - {1'b0, data_length};
      end else begin
        remainder <= remainder_shifted;
      end
    end
  end

  // ===========================================================================
  // Named code sets and slots
  // ===========================================================================

  logic name_data;
  logic name_pilot;

  always_comb begin
    case (desc.mode)
      MODE_DUAL: begin
        name_data  = 1'b1;
        name_pilot = 1'b1;
      end
      MODE_PILOT: begin
        name_data  = 1'b0;
        name_pilot = 1'b1;
      end
      MODE_DATA: begin
        name_data  = 1'b1;
        name_pilot = 1'b0;
      end
      MODE_FULL: begin
        name_data  = desc.both || !desc.channel;
        name_pilot = desc.both || desc.channel;
      end
      default: begin
        name_data  = !desc.channel;
        name_pilot = desc.channel;
      end
    endcase

    named_sets = '0;
    named_sets[desc.noise_set] = 1'b1;
    if (name_data) named_sets[desc.data_set] = 1'b1;
    if (name_pilot) named_sets[desc.pilot_set] = 1'b1;

    named_slots = '0;
    if (RECEIVER) begin
      case (desc.source)
        SOURCE_SLOT0:  named_slots = 2'b01;
        SOURCE_SLOT1:  named_slots = 2'b10;
        SOURCE_JOINED: named_slots = 2'b11;
        default:       named_slots = 2'b00;
      endcase
    end
  end

  // ===========================================================================
  // Partition
  // ===========================================================================

  // The snapshot's last byte, base + length - 1, is formed in two halves
  logic [     LOW_W-1:0] length_less;
  logic [       LOW_W:0] last_low;
  logic [    HIGH_W-1:0] last_high;
  logic                  last_carry;
  logic                  window_first_ok;
  logic                  window_last_ok;
  logic                  sets_inside;
  logic                  slots_inside;
  logic                  partition_ok;

  always_ff @(posedge clk) begin
    if (step[0]) length_less <= desc.length - LOW_W'(1);
    if (step[1]) last_low <= {1'b0, desc.base[LOW_W-1:0]} + {1'b0, length_less};
    if (step[2]) {last_carry, last_high} <= {1'b0, desc.base[AXI_ADDR_W-1:LOW_W]} +
                                            (HIGH_W + 1)'(last_low[LOW_W]);
    if (step[3]) begin
      window_first_ok <= desc.base[AXI_ADDR_W-1:PAGE_W] >= part_first;
      window_last_ok  <= !last_carry &&
                         {last_high, last_low[LOW_W-1:PAGE_W]} <= part_last;
      sets_inside     <= (named_sets & ~part_sets) == '0;
      slots_inside    <= (named_slots & ~part_slots) == '0;
    end
  end

  assign partition_ok = sets_inside && (RECEIVER ? slots_inside : window_first_ok && window_last_ok);

  // ===========================================================================
  // Verdict
  // ===========================================================================

  function automatic logic length_ok(input logic [SEC_LEN_W-1:0] length);
    return length != '0 && length <= SEC_LEN_W'(SECONDARY_MAX);
  endfunction

  logic        mode_ok;
  logic        k_ok;
  logic        k_data_ok;
  logic        full_ok;
  logic        window_ok;
  logic        codes_ok;
  logic        slot_ok;
  logic        source_ok;
  sbk_submit_e verdict;

  always_comb begin
    mode_ok = desc.mode <= MODE_FULL;

    k_data_ok = desc.k != '0 && {2'b0, desc.k} <= data_length;
    full_ok = desc.k == K_W'(1) ? desc.blocks != '0 && desc.blocks <= K_W'(BLOCKS_MAX)
                                : desc.k == K_W'(2) && !desc.both && !desc.blocks[0] &&
                                  desc.blocks != '0 && desc.blocks <= K_W'(BLOCKS_MAX);
    case (desc.mode)
      MODE_DUAL:  k_ok = k_data_ok && desc.k <= K_W'(DUAL_K_MAX) && remainder == '0;
      MODE_PILOT: k_ok = desc.k != '0 && desc.k <= K_W'(PILOT_K_MAX);
      MODE_DATA:  k_ok = k_data_ok && desc.k <= K_W'(DATA_K_MAX);
      MODE_FULL:  k_ok = full_ok;
      default:    k_ok = desc.k != '0 && desc.k <= K_W'(EXHAUSTIVE_K_MAX);
    endcase

    window_ok = desc.mode == MODE_FULL ||
                (desc.log2_w >= 4'(LOG2_W_MIN) && desc.log2_w <= 4'(LOG2_W_MAX));

    codes_ok = length_ok(noise_length) && (!name_data || length_ok(data_length)) &&
               (!name_pilot || length_ok(pilot_length));

    if (RECEIVER) begin
      case (desc.source)
        SOURCE_SLOT0: slot_ok = slot_state[0] == SLOT_VALID && slot_owner[0] == check_ctx;
        SOURCE_SLOT1: slot_ok = slot_state[1] == SLOT_VALID && slot_owner[1] == check_ctx;
        SOURCE_JOINED:
        slot_ok = slot_state[0] == SLOT_VALID && slot_owner[0] == check_ctx &&
                  slot_state[1] == SLOT_VALID && slot_owner[1] == check_ctx && slot_joined;
        default: slot_ok = 1'b0;
      endcase
    end else begin
      slot_ok = 1'b1;
    end

    source_ok = slot_ok && desc.start != '0 && need < NEED_W'(desc.length);

    if (!mode_ok) verdict = SUBMIT_BAD_MODE;
    else if (!k_ok) verdict = SUBMIT_BAD_K;
    else if (!window_ok) verdict = SUBMIT_BAD_WINDOW;
    else if (!codes_ok) verdict = SUBMIT_BAD_CODES;
    else if (!source_ok) verdict = SUBMIT_BAD_SOURCE;
    else if (desc.bin_count == '0) verdict = SUBMIT_BAD_BINS;
    else if (!rate_ok) verdict = SUBMIT_BAD_RATE;
    else if (!partition_ok) verdict = SUBMIT_BAD_PARTITION;
    else verdict = SUBMIT_ACCEPTED;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) status <= SUBMIT_ACCEPTED;
    else if (step[9]) status <= verdict;
  end

endmodule
