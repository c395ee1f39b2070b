// =============================================================================
// sbk_xmul_pkg.sv : sequencer and multiplier local types
// =============================================================================

package sbk_xmul_pkg;
  import sbk_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int BEAT_W = LOG2_N - 2;  // beat index in a frame
  localparam int BANKS = 4;  // spectrum banks
  localparam int BANK_DEPTH = N / (LANES * BANKS);
  localparam int BANK_ADDR_W = LOG2_N - 4;
  localparam int WORD_W = LANES * 2 * MANT_W;  // one bank word
  localparam int MAX_W = MANT_W;  // recorded maximum
  localparam int BL_W = 5;  // bit length of a maximum
  localparam int SHIFT_W = 5;  // product shift
  localparam int PLANE_PILOT = 10;  // first pilot plane
  localparam int CHIP_ACC_W = LOG2_NP + 14;  // i * 10230
  localparam int CHIP_STEP = 10230;
  localparam int CHIP_WORDS = 320;  // primary words per set
  localparam int CHIP_ROWS = CHIP_WORDS / 2;  // rows per set and bank
  localparam int CHIP_DEPTH = CODE_SETS * CHIP_ROWS;
  localparam int CHIP_ADDR_W = $clog2(CHIP_DEPTH);
  localparam int SEC_WORD0 = 320;  // first secondary word
  localparam int SEC_LEN_WORD = 324;

  // ===========================================================================
  // Spectrum targets
  // ===========================================================================

  typedef enum logic [1:0] {
    SPEC_SIGNAL0 = 2'd0,
    SPEC_SIGNAL1 = 2'd1,
    SPEC_CODE_D  = 2'd2,
    SPEC_CODE_P  = 2'd3
  } sbk_spec_e;

  // ===========================================================================
  // Frame sources on the FFT input
  // ===========================================================================

  typedef enum logic [1:0] {
    SOURCE_WIPE    = 2'd0,
    SOURCE_REPLICA = 2'd1,
    SOURCE_PRODUCT = 2'd2
  } sbk_feed_source_e;

  // Frame as the sequencer hands it to the feeder
  typedef struct packed {
    sbk_feed_source_e       source;
    sbk_frame_hdr_t         hdr;
    logic                   signal_buffer;  // product operand X
    logic                   pilot;          // product rotated by -j
    logic [SHIFT_W-1:0]     shift;          // product shift sh
    logic [CHIP_ADDR_W-1:0] chip_base;      // replica code set row
  } sbk_feed_frame_t;

  // Frame as the output side needs it, queued in FFT order
  typedef struct packed {
    sbk_tag_t               tag;
    sbk_frame_kind_e        kind;
    logic                   signal_buffer;
    logic [PLANE_IDX_W-1:0] plane;
    logic [K_W-1:0]         block;
    logic                   full;           // full-code-space bin
    logic                   final_frame;    // the bin's last inverse frame
    logic                   header_frame;   // writes wait for the bin header
    logic                   slot_first;     // restarts the overflow flag
    logic                   parity;         // slot parity
    logic                   safe;
    logic [PHASE_W-1:0]     w0;
    logic [3:0]             log2_w;
    logic                   killed;
  } sbk_out_frame_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [BL_W-1:0] bit_length(input logic [MAX_W-1:0] value);
    bit_length = '0;
    for (int b = 0; b < MAX_W; b++) begin
      if (value[b]) bit_length = BL_W'(b + 1);
    end
  endfunction

  // First row of a code set, 160 rows per set
  function automatic logic [CHIP_ADDR_W-1:0] set_row(input logic [CODE_SET_W-1:0] set);
    set_row = (CHIP_ADDR_W'(set) << 7) + (CHIP_ADDR_W'(set) << 5);
  endfunction

  // Channel of a single-channel mode, 1 for the pilot channel
  function automatic logic single_pilot(input sbk_mode_e mode, input logic channel);
    case (mode)
      MODE_PILOT: single_pilot = 1'b1;
      MODE_DATA:  single_pilot = 1'b0;
      default:    single_pilot = channel;
    endcase
  endfunction

  function automatic int ones(input logic [FFT_STAGES-1:0] sched);
    ones = 0;
    for (int s = 0; s < FFT_STAGES; s++) ones += int'(sched[s]);
  endfunction

  localparam int SCALE_INV = ones(SCHED_INV_NOMINAL);
  localparam int SCALE_SAFE = ones(SCHED_SAFE);

  // Kill match of a slot tag, see the kill interface
  function automatic logic kill_hits(input sbk_tag_t kill_tag, input logic whole_job,
                                     input sbk_tag_t tag);
    logic same_job;
    same_job = (kill_tag.ctx == tag.ctx) && (kill_tag.job == tag.job);
    kill_hits = same_job
             && (whole_job || kill_tag.noise || (!tag.noise && (tag.bin >= kill_tag.bin)));
  endfunction

endpackage
