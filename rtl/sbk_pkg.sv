// =============================================================================
// sbk_pkg.sv : Springbok-ACQ shared parameters and types
// =============================================================================

package sbk_pkg;

  // ===========================================================================
  // Size selection
  // ===========================================================================

  // SBK_LAYOUT_SIZE selects the reduced size that the layout flow runs at.
  // SBK_LAYOUT_SMALL_FFT takes it down to 16 points for the FFT laid out
  // alone.
`ifdef SBK_LAYOUT_SIZE
`ifdef SBK_LAYOUT_SMALL_FFT
  localparam int LOG2_N          = 4;
`else
  localparam int LOG2_N          = 12;
`endif
  localparam int LOG2_W_MAX      = 8;
`else
  localparam int LOG2_N          = 15;
  localparam int LOG2_W_MAX      = 11;
`endif

  localparam int N               = 1 << LOG2_N;          // FFT points
  localparam int LOG2_NP         = LOG2_N - 1;
  localparam int NP              = 1 << LOG2_NP;         // samples per period
  localparam int W_MAX           = 1 << LOG2_W_MAX;      // window phases
  localparam int LOG2_W_MIN      = 6;
  localparam int FFT_STAGES      = LOG2_N;
  localparam int LANES           = 4;                    // samples per cycle
  localparam int FRAME_CYCLES    = N / LANES;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int MANT_W          = 18;                   // FFT mantissa
  localparam int EXP_W           = 7;                    // block exponent
  localparam int SAMPLE_W        = 4;                    // front-end I or Q
  localparam int STAT_W          = 32;                   // float statistic
  localparam int STAT_MANT_W     = 24;
  localparam int STAT_EXP_W      = 8;
  localparam int STAT_EXP_BIAS   = 64;
  localparam int COMB_W          = 32;                   // combination word
  localparam int PHASE_W         = LOG2_NP;
  localparam int WIN_IDX_W       = LOG2_W_MAX;
  localparam int PLANES          = 20;
  localparam int PLANE_IDX_W     = 5;
  localparam int K_MAX           = 20;
  localparam int K_W             = 5;
  localparam int BIN_W           = 8;
  localparam int JOB_W           = 8;
  localparam int CTX             = 4;
  localparam int CTX_W           = 2;
  localparam int QUEUE_DEPTH     = 4;
  localparam int CODE_SETS       = 16;
  localparam int CODE_SET_W      = 4;
  localparam int PRIMARY_CHIPS   = 10230;
  localparam int SECONDARY_MAX   = 100;
  localparam int SECONDARY_W     = 128;
  localparam int SEC_LEN_W       = 7;
  localparam int NCO_W           = 32;
  localparam int RATE_W          = 32;
  localparam int RATE_FRAC_W     = 30;
  localparam int AXI_ADDR_W      = 40;
  localparam int AXI_DATA_W      = 128;
  localparam int AXI_ID_W        = 4;
  localparam int APB_ADDR_W      = 16;
  localparam int APB_DATA_W      = 32;
  localparam int PEAKS           = 8;
  localparam int RECORD_WORDS    = 32;
  localparam int DESC_WORDS      = 16;
  localparam int THRESH_W        = 16;
  localparam int THRESH_FRAC_W   = 4;
  localparam int BLOCKS_MAX      = 20;                   // full code space
  localparam int WEIGHT_W        = 4;
  localparam int TIMEOUT_W       = 24;                   // 1,024-cycle units
  localparam int TIMEOUT_UNIT    = 1024;
  localparam int PAGE_W          = 12;                   // AXI window pages
  localparam int RING_RECORD_BYTES = 4 * RECORD_WORDS;
  localparam int SLOT_SEQ_W      = 4;                    // slot sequence number
  localparam int SLOTS_IN_FLIGHT = 8;                    // per context, below 2^SLOT_SEQ_W

  // ===========================================================================
  // Snapshot store
  // ===========================================================================

  localparam int SLOT_SAMPLES    = 225280 >> (15 - LOG2_N);
  localparam int SNAP_IDX_W      = 20;                   // joined slots
  localparam int INGEST_BEAT     = 8;                    // samples per beat

  // ===========================================================================
  // FFT scaling schedules, bit s scales stage s by one half
  // ===========================================================================

  // Even stages and the last odd stage, which holds receiver noise near
  // 4-bit full scale clear of saturation
  function automatic logic [FFT_STAGES-1:0] sched_fwd_nominal();
    logic [FFT_STAGES-1:0] sched;
    sched = '0;
    for (int s = 0; s < FFT_STAGES; s += 2) sched[s] = 1'b1;
    sched[FFT_STAGES-1-(FFT_STAGES%2)] = 1'b1;
    return sched;
  endfunction

  function automatic logic [FFT_STAGES-1:0] sched_inv_nominal();
    logic [FFT_STAGES-1:0] sched;
    sched = '0;
    for (int s = 0; s < FFT_STAGES; s += 2) sched[s] = 1'b1;
    return sched;
  endfunction

  localparam logic [FFT_STAGES-1:0] SCHED_FWD_NOMINAL = sched_fwd_nominal();
  localparam logic [FFT_STAGES-1:0] SCHED_INV_NOMINAL = sched_inv_nominal();
  localparam logic [FFT_STAGES-1:0] SCHED_SAFE        = '1;

  // Replica and noise-code frames: +/- REPLICA_AMPLITUDE on I, zero on Q
  localparam int REPLICA_AMPLITUDE = 65536;

  // ===========================================================================
  // Modes and kinds
  // ===========================================================================

  typedef enum logic [2:0] {
    MODE_DUAL        = 3'd0,
    MODE_PILOT       = 3'd1,
    MODE_DATA        = 3'd2,
    MODE_EXHAUSTIVE  = 3'd3,
    MODE_FULL        = 3'd4
  } sbk_mode_e;

  typedef enum logic [2:0] {
    FRAME_SIGNAL     = 3'd0,   // forward transform of a signal block
    FRAME_NOISE_CODE = 3'd1,   // forward transform of the noise code
    FRAME_REPLICA_D  = 3'd2,   // forward transform of the data replica
    FRAME_REPLICA_P  = 3'd3,   // forward transform of the pilot replica
    FRAME_INV_D      = 3'd4,   // inverse of the data product
    FRAME_INV_P      = 3'd5    // inverse of the pilot product
  } sbk_frame_kind_e;

  typedef enum logic [3:0] {
    STATUS_OK        = 4'd0,
    STATUS_ABORTED   = 4'd1,
    STATUS_TIMEOUT   = 4'd2,
    STATUS_AXI_ERROR = 4'd3,
    STATUS_FLUSHED   = 4'd4
  } sbk_status_e;

  typedef enum logic [3:0] {
    SUBMIT_ACCEPTED    = 4'd0,
    SUBMIT_QUEUE_FULL  = 4'd1,
    SUBMIT_BAD_MODE    = 4'd2,
    SUBMIT_BAD_K       = 4'd3,
    SUBMIT_BAD_WINDOW  = 4'd4,
    SUBMIT_BAD_CODES   = 4'd5,
    SUBMIT_BAD_SOURCE  = 4'd6,
    SUBMIT_BAD_BINS    = 4'd7,
    SUBMIT_BAD_RATE    = 4'd8,
    SUBMIT_BAD_PARTITION = 4'd9
  } sbk_submit_e;

  typedef enum logic [1:0] {
    SLOT_FREE        = 2'd0,
    SLOT_CAPTURING   = 2'd1,
    SLOT_VALID       = 2'd2
  } sbk_slot_state_e;

  // Snapshot source in the receiver build
  typedef enum logic [1:0] {
    SOURCE_SLOT0     = 2'd0,
    SOURCE_SLOT1     = 2'd1,
    SOURCE_JOINED    = 2'd2
  } sbk_source_e;

  // ===========================================================================
  // Slot tag, carried by every stream
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [JOB_W-1:0]      job;
    logic [BIN_W-1:0]      bin;
    logic                  noise;     // the job's noise pass
    logic [SLOT_SEQ_W-1:0] seq;       // slot of the context, in issue order
  } sbk_tag_t;

  // Sequence number within first to last, modulo 2^SLOT_SEQ_W. The range is
  // empty when last is first - 1.
  function automatic logic seq_within(input logic [SLOT_SEQ_W-1:0] value,
                                      input logic [SLOT_SEQ_W-1:0] first,
                                      input logic [SLOT_SEQ_W-1:0] last);
    logic [SLOT_SEQ_W-1:0] offset;
    logic [SLOT_SEQ_W-1:0] count;
    offset = value - first;
    count  = last - first + SLOT_SEQ_W'(1);
    return offset < count;
  endfunction

  // ===========================================================================
  // Descriptor as held by the scheduler
  // ===========================================================================

  typedef struct packed {
    sbk_mode_e                mode;
    logic                     channel;       // single-channel modes, 1 = pilot
    logic [K_W-1:0]           k;             // coherent blocks, 1 to 20
    logic [K_W-1:0]           blocks;        // full code space, 1 to 20
    logic                     both;          // full code space, both channels
    logic [3:0]               log2_w;        // window size
    logic [PHASE_W-1:0]       w0;            // window start
    logic [BIN_W-1:0]         bin_count;     // Doppler bins, 1 to 255
    logic [CODE_SET_W-1:0]    data_set;
    logic [CODE_SET_W-1:0]    pilot_set;
    logic [CODE_SET_W-1:0]    noise_set;
    logic [NCO_W-1:0]         f0;
    logic [NCO_W-1:0]         df;
    logic [RATE_W-1:0]        r0;
    logic [RATE_W-1:0]        dr;
    logic [SNAP_IDX_W-1:0]    start;         // first input sample
    logic [SNAP_IDX_W-1:0]    length;        // snapshot samples available
    logic [THRESH_W-1:0]      threshold;     // UQ12.4 factor
    sbk_source_e              source;        // receiver build
    logic [AXI_ADDR_W-1:0]    base;          // offload build, byte address
  } sbk_desc_t;

  // ===========================================================================
  // Context setup, registers to scheduler
  // ===========================================================================

  typedef struct packed {
    logic [WEIGHT_W-1:0]           weight;        // 1 to 15, 0 serves as 1
    logic                          high_priority;
    logic [TIMEOUT_W-1:0]          timeout;       // 0 = none
    logic [CODE_SETS-1:0]          code_sets;     // partition
    logic [1:0]                    slots;         // partition, receiver build
    logic [AXI_ADDR_W-1:PAGE_W]    window_first;  // partition, offload build
    logic [AXI_ADDR_W-1:PAGE_W]    window_last;
  } sbk_ctx_cfg_t;

  // ===========================================================================
  // Slot command, scheduler to sequencer
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t                 tag;
    logic                     safe;          // safe schedule on every frame
    logic                     new_job;       // replicas must be transformed
    sbk_mode_e                mode;
    logic                     channel;
    logic [K_W-1:0]           k;
    logic [K_W-1:0]           blocks;        // full code space
    logic                     both;          // full code space
    logic [3:0]               log2_w;
    logic [PHASE_W-1:0]       w0;
    logic [CODE_SET_W-1:0]    data_set;
    logic [CODE_SET_W-1:0]    pilot_set;
    logic [CODE_SET_W-1:0]    noise_set;
    logic [NCO_W-1:0]         carrier;       // f0 + bin * df
    logic [RATE_W-1:0]        rate;          // r0 + bin * dr
    logic [SNAP_IDX_W-1:0]    start;
    sbk_source_e              source;
    logic [AXI_ADDR_W-1:0]    base;
    logic [THRESH_W-1:0]      threshold;
    logic                     last_bin;      // final bin of the job
  } sbk_slot_cmd_t;

  // ===========================================================================
  // Block command, sequencer to wipe
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t                 tag;
    logic [K_W-1:0]           block;         // 0 restarts from start
    logic [NCO_W-1:0]         carrier;
    logic [RATE_W-1:0]        rate;
    logic [SNAP_IDX_W-1:0]    start;
    sbk_source_e              source;
    logic [AXI_ADDR_W-1:0]    base;
  } sbk_block_cmd_t;

  // ===========================================================================
  // Snapshot read request, wipe to ingest
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t                 tag;
    logic [SNAP_IDX_W-1:0]    first;         // first input sample
    logic [SNAP_IDX_W-1:0]    count;         // input samples
    sbk_source_e              source;
    logic [AXI_ADDR_W-1:0]    base;
  } sbk_read_req_t;

  // ===========================================================================
  // Frame header, on every beat into and out of the FFT
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t                 tag;
    sbk_frame_kind_e          kind;
    logic [K_W-1:0]           block;
    logic                     inverse;
    logic [FFT_STAGES-1:0]    sched;
    logic [EXP_W-1:0]         exponent;      // input side, or output side
    logic                     killed;
  } sbk_frame_hdr_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] re;
    logic signed [MANT_W-1:0] im;
  } sbk_cplx_t;

  // ===========================================================================
  // Bin header, sequencer to combiner
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t                 tag;
    sbk_mode_e                mode;
    logic                     channel;
    logic [K_W-1:0]           k;
    logic [K_W-1:0]           blocks;        // full code space
    logic                     both;          // full code space
    logic [3:0]               log2_w;
    logic [PHASE_W-1:0]       w0;
    logic [SEC_LEN_W-1:0]     data_len;      // N_d
    logic [SEC_LEN_W-1:0]     pilot_len;     // N_p
    logic [SECONDARY_W-1:0]   data_code;     // bit i = 1 means chip -1
    logic [SECONDARY_W-1:0]   pilot_code;
    logic [PLANES-1:0][EXP_W-1:0] plane_exp;
  } sbk_bin_hdr_t;

  // ===========================================================================
  // Float statistic {exponent, mantissa}, compares as an unsigned word
  // ===========================================================================

  typedef struct packed {
    logic [STAT_EXP_W-1:0]    exponent;
    logic [STAT_MANT_W-1:0]   mantissa;
  } sbk_stat_t;

  // ===========================================================================
  // Combiner results to the peak unit
  // ===========================================================================

  typedef enum logic [1:0] {
    RESULT_PHASE     = 2'd0,   // one phase of a bin
    RESULT_BIN_END   = 2'd1,   // bin finished, overflow decides
    RESULT_NOISE     = 2'd2    // noise-pass mean
  } sbk_result_kind_e;

  typedef struct packed {
    sbk_tag_t                 tag;
    sbk_result_kind_e         kind;
    logic [PHASE_W-1:0]       phase;
    sbk_stat_t                stat;          // statistic or noise mean
    logic [COMB_W-1:0]        combination;
    logic                     overflow;      // bin end
    logic [31:0]              hypotheses;    // bin end, this bin
    logic [31:0]              accesses;      // bin end, this bin
  } sbk_result_t;

  // ===========================================================================
  // Job record
  // ===========================================================================

  typedef struct packed {
    sbk_stat_t                stat;
    logic [BIN_W-1:0]         bin;
    logic [PHASE_W-1:0]       phase;
    logic [COMB_W-1:0]        combination;
  } sbk_peak_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [JOB_W-1:0]         job;
    sbk_status_e              status;
    logic [BIN_W-1:0]         bins_done;     // committed bins
    logic [BIN_W-1:0]         fail_bin;      // bin named by an error
    logic [3:0]               peak_count;
    logic [7:0]               retries;
    sbk_stat_t                noise_mean;
    sbk_stat_t                threshold;
    logic [31:0]              above;         // phases above threshold
    logic [31:0]              hypotheses;
    logic [31:0]              accesses;
    sbk_peak_t [PEAKS-1:0]    peaks;         // strongest first
  } sbk_record_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LOG2_N-1:0] bitrev(input logic [LOG2_N-1:0] value);
    for (int i = 0; i < LOG2_N; i++) bitrev[i] = value[LOG2_N-1-i];
  endfunction

endpackage
