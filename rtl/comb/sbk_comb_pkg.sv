// =============================================================================
// sbk_comb_pkg.sv : combiner widths, sizes and internal types
// =============================================================================

package sbk_comb_pkg;
  import sbk_pkg::*;

  // verilog_format: off

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int CONTEXTS       = 4;                    // bin contexts
  localparam int CTX_IDX_W      = 2;
  localparam int SEQ_W          = 3;                    // header sequence
  localparam int HELD_MAX       = 2;                    // header sets
  localparam int ACC_LANES      = 64;                   // stage 1
  localparam int HALF_LANES     = ACC_LANES / 2;        // split data lanes
  localparam int SQ_LANES       = 64;                   // stage 2
  localparam int PAIRS          = 4;                    // sign pairs
  localparam int ALIGN_PICKS    = SQ_LANES / PAIRS;     // alignments a cycle
  localparam int CANDIDATES     = ACC_LANES / ALIGN_PICKS; // lanes a pick chooses from
  localparam int TABLE_BLOCKS   = 5;                    // blocks per table
  localparam int TABLE_SIZE     = 1 << (TABLE_BLOCKS - 1);
  localparam int TABLE_GROUPS   = SQ_LANES / TABLE_SIZE;
  localparam int ROUND_W        = 2;
  localparam int PICK_W         = 5;
  localparam int T_W            = 5;                    // block counter
  localparam int HALF_PLANES    = PLANES / 2;           // dual channel split
  localparam int OPERAND_SLOTS  = 2;
  localparam int RESULT_SLOTS   = 8;
  localparam int SQUARE_LATENCY = 6;
  localparam int FLOAT_LATENCY  = 2;
  localparam int TREE_LEVELS    = $clog2(SQ_LANES);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int ACC_W          = 24;                   // sums of 20 operands
  localparam int MAG_W          = 22;                   // |S| below 2^22
  localparam int HALF_W         = MAG_W / 2;
  localparam int SQ_W           = 2 * MAG_W;
  localparam int POWER_W        = SQ_W + 1;
  localparam int PILOT_LOW_W    = ACC_W / 2;            // pilot sum split
  localparam int PILOT_HIGH_W   = ACC_W - PILOT_LOW_W;
  localparam int NOISE_W        = 50;
  localparam int SHIFT_W        = 5;
  localparam int SHIFT_MAX      = 19;
  localparam int EXP_BASE_W     = 10;                   // signed
  localparam int ALIGN_Q_W      = 16;                   // combination field
  localparam int COUNT_W        = 32;
  localparam int NP_COUNT_W     = LOG2_NP + 1;
  localparam int W_COUNT_W      = WIN_IDX_W + 1;

  // F() adds L - 24 + 64 to the scale exponent
  localparam int FLOAT_OFFSET   = STAT_EXP_BIAS - STAT_MANT_W;

  // verilog_format: on

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [SECONDARY_W-1:0] code_vec_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } sbk_comb_sum_t;

  // Pilot sum R_sum - 2 minority, low half with its borrow and high half
  typedef struct packed {
    logic [PILOT_LOW_W:0] re;
    logic [PILOT_LOW_W:0] im;
  } sbk_comb_pilot_low_t;

  typedef struct packed {
    logic [PILOT_HIGH_W-1:0] re;
    logic [PILOT_HIGH_W-1:0] im;
  } sbk_comb_pilot_high_t;

  // Bin context, from the header and its setup pass
  typedef struct packed {
    sbk_tag_t                     tag;
    sbk_mode_e                    mode;
    logic [K_W-1:0]               k;
    logic [K_W-1:0]               steps;       // stage 1 cycles a round
    logic                         data_split;  // data blocks in two halves
    logic [ACC_LANES-1:0]         past;        // upper half starts in D2
    logic [PICK_W-1:0]            table_picks; // exhaustive picks a phase
    logic [TABLE_BLOCKS-2:0]      table_mask;  // exhaustive table symmetry
    logic [3:0]                   log2_w;
    logic [PHASE_W-1:0]           w0;
    logic [SEC_LEN_W-1:0]         np;          // alignments in the lanes
    logic [ROUND_W-1:0]           last_round;
    logic [PLANES-1:0]            plane_mask;
    shift_t [PLANES-1:0]          shift;
    logic signed [EXP_BASE_W-1:0] exp_base;
    code_vec_t                    pilot_code;
    code_vec_t                    data_code;   // data chips repeated to the lanes
    code_vec_t                    data_start;  // first chip of a data symbol
    code_vec_t                    flip;        // window minority is +1
    logic [COUNT_W-1:0]           hypotheses;  // per bin
    logic [COUNT_W-1:0]           accesses;    // per bin
  } sbk_comb_bin_t;

  // Phase token through the pipeline
  typedef struct packed {
    logic [CTX_IDX_W-1:0] ctx;
    logic [SEQ_W-1:0]     seq;
    logic [WIN_IDX_W-1:0] index;
  } sbk_comb_token_t;

  // Stage 1 result of one alignment
  typedef struct packed {
    logic          valid;
    logic          flip;
    logic          crossing;
    sbk_comb_sum_t minority;
    sbk_comb_sum_t first;     // D1
    sbk_comb_sum_t second;    // D2
  } sbk_comb_lane_t;

  // Phase result of stage 2
  typedef struct packed {
    sbk_comb_token_t   token;
    sbk_stat_t         stat;
    logic [COMB_W-1:0] combination;
  } sbk_comb_phase_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic [W_COUNT_W-1:0] window_size(input logic [3:0] log2_w);
    return W_COUNT_W'(1) << log2_w;
  endfunction

  // Rotate a code by one chip modulo its length, so bit 0 takes chip 1
  function automatic code_vec_t rotate_code(input code_vec_t code,
                                            input logic [SEC_LEN_W-1:0] length);
    code_vec_t last;
    last = code_vec_t'(1) << (length - 1'b1);
    return ({1'b0, code[SECONDARY_W-1:1]} & ~last) | (last & {SECONDARY_W{code[0]}});
  endfunction

endpackage
