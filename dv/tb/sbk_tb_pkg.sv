// =============================================================================
// sbk_tb_pkg.sv : top-level testbench classes and model imports
// =============================================================================

package sbk_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import sbk_pkg::*;

  // ===========================================================================
  // Transaction model
  // ===========================================================================

  import "DPI-C" function void         sbk_model_init(input int log2_n);
  import "DPI-C" function void         sbk_model_code_word(input int set, input int word,
                                                           input int unsigned data);
  import "DPI-C" function void         sbk_model_snapshot_clear();
  import "DPI-C" function void         sbk_model_snapshot_sample(input int index, input int code_byte);
  import "DPI-C" function void         sbk_model_desc_word(input int index, input int unsigned data);
  import "DPI-C" function int          sbk_model_run_job(input int ctx, input int job);
  import "DPI-C" function int unsigned sbk_model_record_word(input int index);
  import "DPI-C" function int          sbk_model_result_count(input int bin);
  import "DPI-C" function int          sbk_model_result_phase(input int bin, input int i);
  import "DPI-C" function int unsigned sbk_model_result_stat(input int bin, input int i);
  import "DPI-C" function int unsigned sbk_model_result_combination(input int bin, input int i);
  import "DPI-C" function int          sbk_model_bin_retried(input int bin);
  import "DPI-C" function int unsigned sbk_model_noise_mean();

`ifdef SBK_REG_HEADER
  // Register header as software sees it
  import "DPI-C" function int          sbk_header_global(input string name);
  import "DPI-C" function int          sbk_header_context(input string name);
  import "DPI-C" function int unsigned sbk_header_mask(input string name);
  import "DPI-C" function int unsigned sbk_header_value(input string name);
  import "DPI-C" function int          sbk_header_block(input int ctx);
  import "DPI-C" function int          sbk_header_ring_word(input int ctx, input int entry, input int word);
  import "DPI-C" function int          sbk_header_ring_entries(input int log2_size, input int offload);
  import "DPI-C" function int          sbk_header_ring_full(input int head, input int tail, input int log2_size,
                                                            input int offload);
  import "DPI-C" function int unsigned sbk_header_entry_address(input int unsigned base_hi,
                                                                input int unsigned base_lo, input int entry,
                                                                input int high);
`endif

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam bit [15:0] REG_ID           = 16'h000;
  localparam bit [15:0] REG_BUILD        = 16'h004;
  localparam bit [15:0] REG_STATUS       = 16'h008;
  localparam bit [15:0] REG_CODE_SEL     = 16'h00C;
  localparam bit [15:0] REG_CODE_DATA    = 16'h010;
  localparam bit [15:0] REG_IRQ_STATUS   = 16'h014;
  localparam bit [15:0] REG_IRQ_ENABLE   = 16'h018;
  localparam bit [15:0] REG_VERSION      = 16'h01C;
  localparam bit [15:0] REG_CAPTURE      = 16'h020;
  localparam bit [15:0] REG_SLOT_STATUS  = 16'h024;
  localparam bit [15:0] REG_SLOT0_FIRST  = 16'h028;
  localparam bit [15:0] REG_SLOT1_FIRST  = 16'h02C;
  localparam bit [15:0] REG_DROPPED      = 16'h030;
  localparam bit [15:0] REG_CONTROL      = 16'h040;

  localparam bit [15:0] CTX_BASE         = 16'h100;
  localparam bit [15:0] CTX_STRIDE       = 16'h100;
  localparam bit [15:0] CTX_DESC         = 16'h000;
  localparam bit [15:0] CTX_SUBMIT       = 16'h040;
  localparam bit [15:0] CTX_SUBMIT_STAT  = 16'h044;
  localparam bit [15:0] CTX_QUEUE        = 16'h048;
  localparam bit [15:0] CTX_ABORT        = 16'h04C;
  localparam bit [15:0] CTX_SETUP        = 16'h050;
  localparam bit [15:0] CTX_RECORD_COUNT = 16'h054;
  localparam bit [15:0] CTX_TIMEOUT      = 16'h058;
  localparam bit [15:0] CTX_CODE_PART    = 16'h05C;
  localparam bit [15:0] CTX_SLOT_PART    = 16'h060;
  localparam bit [15:0] CTX_WINDOW_FIRST = 16'h064;
  localparam bit [15:0] CTX_WINDOW_LAST  = 16'h068;
  localparam bit [15:0] CTX_RING_BASE_LO = 16'h06C;
  localparam bit [15:0] CTX_RING_BASE_HI = 16'h070;
  localparam bit [15:0] CTX_RING_SIZE    = 16'h074;
  localparam bit [15:0] CTX_RING_HEAD    = 16'h078;
  localparam bit [15:0] CTX_RING_TAIL    = 16'h07C;
  localparam bit [15:0] CTX_RING_ERROR   = 16'h080;
  localparam bit [15:0] CTX_SLOT_COUNT   = 16'h084;
  localparam bit [15:0] CTX_BIN_COUNT    = 16'h088;
  localparam bit [15:0] CTX_HYPOTHESES   = 16'h08C;
  localparam bit [15:0] CTX_ACCESSES     = 16'h090;

  // on-chip rings of the receiver build
  localparam bit [15:0] RING_WINDOW      = 16'h1000;
  localparam bit [15:0] RING_CTX_STRIDE  = 16'h0400;
  localparam int        RING_RX_LOG2_MAX = 3;

  localparam bit [31:0] ID_VALUE         = 32'h53424B41;
  localparam int        CODE_SET_WORDS   = 325;

  // ===========================================================================
  // Signal timeline
  // ===========================================================================

  // Input samples per nominal code period, 20.46 Msps against 16.384 Msps
  // after the resampler. The layout size keeps the same rate word, so its
  // input carries about four chips per sample.
  localparam real       RATE_NOMINAL  = 20.46e6 / 16.384e6;
  localparam real       PERIOD_IN     = NP * RATE_NOMINAL;
  localparam real       L5_CARRIER_HZ = 1176.45e6;
  localparam real       PERIOD_S      = 1.0e-3;
  localparam real       TWO_PI        = 6.283185307179586;

  // Rate word of one input sample per output sample
  localparam real       RATE_ONE      = 1073741824.0;
  localparam bit [31:0] RATE_ONE_WORD = 32'h4000_0000;

  // ===========================================================================
  // Monitor hub, filled by the bound monitors
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    sbk_tag_t        tag;
    bit              commit;
  } sbk_bin_event_t;

  typedef struct {
    longint unsigned cycle;
    sbk_tag_t        tag;
    bit              whole_job;
  } sbk_kill_t;

  typedef struct {
    longint unsigned cycle;
    sbk_tag_t        tag;
    bit              safe;
    bit              new_job;
  } sbk_slot_event_t;

  typedef struct {
    longint unsigned cycle;
    sbk_tag_t        tag;
  } sbk_plane_event_t;

  typedef struct {
    longint unsigned cycle;
    sbk_tag_t        tag;
    sbk_frame_kind_e kind;
    bit              inverse;
  } sbk_frame_event_t;

  // consecutive cycles of one condition
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } sbk_cycle_run_t;

  class sbk_hub;
    static longint unsigned  core_cycle;
    static sbk_record_t      records[$];
    static sbk_result_t      results[$];
    static sbk_bin_event_t   bin_events[$];
    static sbk_read_req_t    requests[$];
    static longint unsigned  request_cycles[$];
    static sbk_kill_t        kills[$];
    static sbk_slot_event_t  slots[$];
    static sbk_plane_event_t plane_headers[$];
    static sbk_frame_event_t fft_frames[$];
    static sbk_cycle_run_t   fft_busy[$];
    static sbk_cycle_run_t   slot_empty[$];
    static bit               linked;
    static realtime          record_offered[4];
    static realtime          record_taken[4];
    static int               errors;
    static longint unsigned  known_cycles;

    // Work of this tag was named by a kill pulse
    static function bit killed(sbk_tag_t tag);
      return killed_within(tag, 0, '1);
    endfunction

    // Work of this tag was named by a kill pulse within the given cycles
    static function bit killed_within(sbk_tag_t tag, longint unsigned first, longint unsigned last);
      foreach (kills[i])
        if (kills[i].cycle >= first && kills[i].cycle <= last
            && kills[i].tag.ctx == tag.ctx && kills[i].tag.job == tag.job
            && (kills[i].whole_job || tag.bin >= kills[i].tag.bin))
          return 1'b1;
      return 1'b0;
    endfunction

    // Latest cycle at or before 'last' in which a slot of this tag was taken
    static function longint unsigned slot_taken(sbk_tag_t tag, longint unsigned last);
      slot_taken = 0;
      foreach (slots[i])
        if (slots[i].cycle <= last && slots[i].tag.ctx == tag.ctx && slots[i].tag.job == tag.job
            && slots[i].tag.bin == tag.bin && slots[i].tag.noise == tag.noise)
          slot_taken = slots[i].cycle;
    endfunction

    static function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction
  endclass

`define SBK_ERROR(ARGS) sbk_hub::fail($sformatf ARGS)

`include "sbk_tb_signal.svh"
`include "sbk_tb_job.svh"
`include "sbk_tb_apb.svh"
`include "sbk_tb_axi.svh"
`include "sbk_tb_fe.svh"
`include "sbk_tb_scoreboard.svh"
`include "sbk_tb_ring.svh"
`include "sbk_tb_env.svh"
`include "sbk_tb_tests.svh"

endpackage
