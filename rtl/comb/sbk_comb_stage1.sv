// =============================================================================
// sbk_comb_stage1.sv : accumulation lanes, one alignment per lane
// =============================================================================

module sbk_comb_stage1
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int                  LANE_IDX_W     = $clog2(ACC_LANES),
  localparam int                  ALIGN_IDX_W    = $clog2(ALIGN_PICKS),
  localparam int                  TABLE_IDX_W    = TABLE_BLOCKS - 1,
  localparam int                  TABLE_BIT_W    = $clog2(TABLE_IDX_W),
  localparam int                  CODE_IDX_W     = $clog2(SECONDARY_W),
  localparam logic [LANE_IDX_W:0] ALIGN_ROUND_UP = (LANE_IDX_W + 1)'(ALIGN_PICKS - 1)
) (
  input logic                         clk,
  input logic                         rst_n,
  input sbk_comb_bin_t [CONTEXTS-1:0] bin_setup,

  // operand register file
  input  logic                         op_valid,
  input  sbk_comb_token_t              op_token,
  input  sbk_cplx_t       [PLANES-1:0] op_operands,
  output logic                         op_pop,

  // bank to stage 2
  output logic                            bank_valid,
  output sbk_comb_lane_t  [ACC_LANES-1:0] bank_lanes,
  output sbk_comb_sum_t                   bank_sum,
  output sbk_comb_sum_t                   bank_upper_sum,
  output sbk_comb_token_t                 bank_token,
  output sbk_mode_e                       bank_mode,
  output logic            [  ROUND_W-1:0] bank_round,
  output logic                            bank_phase_first,
  output logic                            bank_phase_last,
  output logic            [   PICK_W-1:0] bank_picks,
  input  logic                            bank_taken,
  input  logic                            bank_release_soon
);

  // ===========================================================================
  // Issue
  // ===========================================================================

  sbk_mode_e                 op_mode;
  logic                      op_table;
  logic                      op_pilot_off;
  logic      [      K_W-1:0] op_k;
  logic      [      K_W-1:0] op_steps;
  logic      [SEC_LEN_W-1:0] op_np;
  logic      [  ROUND_W-1:0] op_last_round;
  code_vec_t                 op_pilot_code;
  code_vec_t                 op_data_code;
  code_vec_t                 op_data_start;
  code_vec_t                 op_flip;
  logic      [      T_W-1:0] block;
  logic      [  ROUND_W-1:0] round;
  logic                      block_last;
  logic                      round_last;
  logic                      write_now;
  logic                      bank_can_take;
  logic                      issue;
  code_vec_t                 pilot_rot;
  code_vec_t                 data_rot;
  code_vec_t                 start_rot;
  code_vec_t                 pilot_now;
  code_vec_t                 data_now;
  code_vec_t                 start_now;
  logic      [  SEC_LEN_W:0] lanes_left;
  logic      [ LANE_IDX_W:0] lanes_used;
  logic      [      T_W-1:0] pilot_block;
  logic      [      T_W-1:0] data_block;
  logic                      op_split;
  logic                      op_data_split;
  logic                      op_data_off;
  logic      [   PICK_W-1:0] round_picks;

  // Table entry l % 16 takes R_t, or R_(5+t), negated when bit t - 1 of
  // the entry index is set. Block 0 of each table is positive.
  function automatic logic table_sign(input int lane, input logic [T_W-1:0] step);
    logic [TABLE_IDX_W-1:0] entry;
    entry = TABLE_IDX_W'(lane % TABLE_SIZE);
    return (step != '0) && entry[TABLE_BIT_W'(step-1'b1)];
  endfunction

  // Each half of the lanes rotated on its own, for split data bins
  function automatic logic [HALF_LANES-1:0] rotate_half(input logic [HALF_LANES-1:0] half,
                                                        input logic [SEC_LEN_W-1:0] length);
    logic [HALF_LANES-1:0] last;
    last = {{(HALF_LANES - 1) {1'b0}}, 1'b1} << (length - 1'b1);
    return ({1'b0, half[HALF_LANES-1:1]} & ~last) | (last & {HALF_LANES{half[0]}});
  endfunction

  function automatic code_vec_t rotate_halves(input code_vec_t code,
                                              input logic [SEC_LEN_W-1:0] length);
    return {
      code[SECONDARY_W-1:ACC_LANES],
      rotate_half(code[ACC_LANES-1:HALF_LANES], length),
      rotate_half(code[HALF_LANES-1:0], length)
    };
  endfunction

  // Code chip of a lane. Rounds never pass the code length, so the index is
  // kept to the code width to avoid reads past its end.
  function automatic logic [CODE_IDX_W-1:0] code_chip(input logic [ROUND_W-1:0] round_now,
                                                      input int lane);
    return CODE_IDX_W'(ACC_LANES * int'(round_now) + lane);
  endfunction

  // Planes past the last read as zero
  function automatic sbk_cplx_t plane_select(input sbk_cplx_t [PLANES-1:0] operands,
                                             input logic [PLANE_IDX_W-1:0] plane);
    sbk_cplx_t selected;
    selected = '0;
    for (int p = 0; p < PLANES; p++) begin
      if (plane == PLANE_IDX_W'(p)) selected = operands[p];
    end
    return selected;
  endfunction

  assign op_mode       = bin_setup[op_token.ctx].mode;
  assign op_table      = (op_mode == MODE_EXHAUSTIVE);
  assign op_k          = bin_setup[op_token.ctx].k;
  assign op_steps      = bin_setup[op_token.ctx].steps;
  assign op_np         = bin_setup[op_token.ctx].np;
  assign op_last_round = bin_setup[op_token.ctx].last_round;
  assign op_pilot_code = bin_setup[op_token.ctx].pilot_code;
  assign op_data_code  = bin_setup[op_token.ctx].data_code;
  assign op_data_start = bin_setup[op_token.ctx].data_start;
  assign op_flip       = bin_setup[op_token.ctx].flip;

  assign block_last    = (block == op_steps - 1'b1);
  assign round_last    = (round == op_last_round);
  assign bank_can_take = !write_now && (!bank_valid || bank_release_soon);
  assign issue         = op_valid && (!block_last || bank_can_take);
  assign op_pop        = issue && block_last && round_last;

  // Rounds start from the unrotated codes, so no reload cycle is needed.
  assign pilot_now     = (block == '0) ? op_pilot_code : pilot_rot;
  assign data_now      = (block == '0) ? op_data_code : data_rot;
  assign start_now     = (block == '0) ? op_data_start : start_rot;

  // The pilot operand carries R_(5+t) to the B table in exhaustive mode.
  always_comb begin
    case (op_mode)
      MODE_DUAL:       pilot_block = T_W'(HALF_PLANES) + block;
      MODE_EXHAUSTIVE: pilot_block = T_W'(TABLE_BLOCKS) + block;
      MODE_DATA:       pilot_block = block + op_steps;
      default:         pilot_block = block;
    endcase
  end

  // The data operand carries block t + steps to the upper half in pilot mode.
  assign op_split = (op_mode == MODE_PILOT);
  assign data_block = op_split ? block + op_steps : block;
  assign op_data_split = (op_mode == MODE_DATA) && bin_setup[op_token.ctx].data_split;
  assign op_pilot_off  = ((op_mode == MODE_DATA) && !op_data_split)
                      || ((op_table || op_data_split) && (pilot_block >= op_k));
  assign op_data_off = op_split && (data_block >= op_k);
  assign lanes_left = (SEC_LEN_W + 1)'(op_np) - ((SEC_LEN_W + 1)'(round) << LANE_IDX_W);

  // lanes and picks of this round
  always_comb begin
    case (op_mode)
      MODE_DUAL, MODE_DATA: round_picks = PICK_W'((lanes_used + ALIGN_ROUND_UP) >> ALIGN_IDX_W);
      MODE_EXHAUSTIVE:      round_picks = bin_setup[op_token.ctx].table_picks;
      default:              round_picks = PICK_W'(1);  // a round fits the squaring lanes
    endcase
  end

  assign lanes_used  = (lanes_left > (SEC_LEN_W + 1)'(ACC_LANES)) ? (LANE_IDX_W + 1)'(ACC_LANES)
                                                                  : (LANE_IDX_W + 1)'(lanes_left);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block <= '0;
      round <= '0;
    end else if (issue) begin
      if (block_last) begin
        block <= '0;
        round <= round_last ? '0 : round + 1'b1;
      end else begin
        block <= block + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pilot_rot <= rotate_code(pilot_now, op_np);
      if (op_data_split) begin
        data_rot  <= rotate_halves(data_now, op_np);
        start_rot <= rotate_halves(start_now, op_np);
      end else begin
        data_rot  <= rotate_code(data_now, op_np);
        start_rot <= rotate_code(start_now, op_np);
      end
    end
  end

  // ===========================================================================
  // Broadcast registers
  // ===========================================================================

  logic                            lane_go;
  logic                            lane_first;
  logic                            lane_last;
  logic                            lane_round_first;
  sbk_cplx_t                       pilot_op;
  sbk_cplx_t                       data_op;
  logic            [ACC_LANES-1:0] mask_valid;
  logic            [ACC_LANES-1:0] mask_minority;
  logic            [ACC_LANES-1:0] mask_negate;
  logic            [ACC_LANES-1:0] mask_take;
  logic            [ACC_LANES-1:0] mask_start;
  logic            [ACC_LANES-1:0] mask_flip;
  sbk_comb_token_t                 lane_token;
  sbk_mode_e                       lane_mode;
  logic                            lane_table;
  logic                            lane_data_split;
  logic            [ACC_LANES-1:0] mask_past;
  logic            [  ROUND_W-1:0] lane_round;
  logic                            lane_phase_last;
  logic            [   PICK_W-1:0] lane_picks;

  always_ff @(posedge clk) begin
    if (!rst_n) lane_go <= 1'b0;
    else lane_go <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      lane_first       <= (block == '0);
      lane_last        <= block_last;
      lane_round_first <= (round == '0);
      lane_phase_last  <= round_last;
      lane_round       <= round;
      lane_token       <= op_token;
      lane_mode        <= op_mode;
      lane_table       <= op_table;
      lane_data_split  <= op_data_split;
      pilot_op         <= op_pilot_off ? '0 : plane_select(op_operands, pilot_block);
      data_op          <= op_data_off ? '0 : plane_select(op_operands, data_block);
      lane_picks       <= round_picks;
      for (int l = 0; l < ACC_LANES; l++) begin
        mask_valid[l]    <= (ACC_LANES * int'(round) + l) < int'(op_np);
        mask_minority[l] <= pilot_now[code_chip(round, l)] ^ op_flip[code_chip(round, l)];
        if (op_table) mask_negate[l] <= table_sign(l, block);
        else mask_negate[l] <= !op_split && data_now[code_chip(round, l)];
        mask_take[l] <= !op_split || (data_now[code_chip(round, l)] ^ op_flip[code_chip(round, l)]);
        mask_start[l] <= !op_table && !op_split && start_now[code_chip(round, l)]
            && !(op_data_split && (l >= HALF_LANES) && op_pilot_off);
        mask_past[l] <= op_data_split && (l >= HALF_LANES) && (block == '0)
            && bin_setup[op_token.ctx].past[l];
        mask_flip[l] <= op_flip[code_chip(round, l)];
      end
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  sbk_comb_sum_t pilot_wide;
  sbk_comb_sum_t data_wide;
  sbk_comb_sum_t sum_acc;
  sbk_comb_sum_t sum_next;
  sbk_comb_sum_t upper_acc;
  sbk_comb_sum_t upper_next;

  assign pilot_wide.re = ACC_W'(pilot_op.re);
  assign pilot_wide.im = ACC_W'(pilot_op.im);
  assign data_wide.re  = ACC_W'(data_op.re);
  assign data_wide.im  = ACC_W'(data_op.im);

  // R_sum of every pilot operand, first round only. In pilot mode the
  // data operands carry the upper half of the blocks, summed apart.
  always_comb begin
    sum_next   = sum_acc;
    upper_next = upper_acc;
    if (lane_round_first) begin
      sum_next.re   = (lane_first ? '0 : sum_acc.re) + pilot_wide.re;
      sum_next.im   = (lane_first ? '0 : sum_acc.im) + pilot_wide.im;
      upper_next.re = (lane_first ? '0 : upper_acc.re) + data_wide.re;
      upper_next.im = (lane_first ? '0 : upper_acc.im) + data_wide.im;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_go) begin
      sum_acc   <= sum_next;
      upper_acc <= upper_next;
    end
  end

  // B table entries and the upper half of a split data bin take the pilot
  // operand.
  logic [ACC_LANES-1:0] pilot_take;

  always_comb begin
    for (int l = 0; l < ACC_LANES; l++) begin
      pilot_take[l] = (lane_table && (l >= TABLE_SIZE)) || (lane_data_split && (l >= HALF_LANES));
    end
  end

  for (genvar l = 0; l < ACC_LANES; l++) begin : g_lane
    sbk_comb_acc_lane u_lane (
        .clk          (clk),
        .go           (lane_go),
        .first        (lane_first),
        .write        (write_now),
        .pilot_op     (pilot_op),
        .data_op      (data_op),
        .pilot_take   (pilot_take[l]),
        .mask_valid   (mask_valid[l]),
        .mask_minority(mask_minority[l]),
        .mask_negate  (mask_negate[l]),
        .mask_take    (mask_take[l]),
        .mask_start   (mask_start[l]),
        .mask_flip    (mask_flip[l]),
        .mask_past    (mask_past[l]),
        .bank         (bank_lanes[l])
    );
  end

  // ===========================================================================
  // Bank
  // ===========================================================================

  assign write_now = lane_go && lane_last;

  always_ff @(posedge clk) begin
    if (!rst_n) bank_valid <= 1'b0;
    else if (write_now) bank_valid <= 1'b1;
    else if (bank_taken) bank_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      bank_sum         <= sum_next;
      bank_upper_sum   <= upper_next;
      bank_token       <= lane_token;
      bank_mode        <= lane_mode;
      bank_round       <= lane_round;
      bank_phase_first <= lane_round_first;
      bank_phase_last  <= lane_phase_last;
      bank_picks       <= lane_picks;
    end
  end

endmodule
