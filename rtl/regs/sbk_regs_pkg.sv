// =============================================================================
// sbk_regs_pkg.sv : register map, ring sizes and record layout
// =============================================================================

package sbk_regs_pkg;
  import sbk_pkg::*;

  // ===========================================================================
  // Identification
  // ===========================================================================

  localparam logic [31:0] ID_VALUE      = 32'h5342_4B41;
  localparam logic [7:0]  VERSION_MAJOR = 8'd1;
  localparam logic [7:0]  VERSION_MINOR = 8'd0;

  // ===========================================================================
  // Rings
  // ===========================================================================

  localparam int RING_COUNT_W     = 16;                    // head and tail
  localparam int RING_SIZE_W      = 4;                     // log2 entries
  localparam int RING_ENTRY_W     = 15;                    // largest ring
  localparam int RING_RX_LOG2_MAX = 3;                     // on-chip rings
  localparam int RING_WORD_IDX_W  = $clog2(RECORD_WORDS);
  localparam int RING_RX_ADDR_W   = CTX_W + RING_RX_LOG2_MAX + RING_WORD_IDX_W;
  localparam int RING_ENTRY_SHIFT = $clog2(RING_RECORD_BYTES);
  localparam int RING_BASE_W      = AXI_ADDR_W - RING_ENTRY_SHIFT;  // 128-byte units

  // ===========================================================================
  // Global register offsets
  // ===========================================================================

  localparam logic [7:0] ADDR_ID          = 8'h00;
  localparam logic [7:0] ADDR_BUILD       = 8'h04;
  localparam logic [7:0] ADDR_STATUS      = 8'h08;
  localparam logic [7:0] ADDR_CODE_SEL    = 8'h0C;
  localparam logic [7:0] ADDR_CODE_DATA   = 8'h10;
  localparam logic [7:0] ADDR_IRQ_STATUS  = 8'h14;
  localparam logic [7:0] ADDR_IRQ_ENABLE  = 8'h18;
  localparam logic [7:0] ADDR_VERSION     = 8'h1C;
  localparam logic [7:0] ADDR_CAPTURE     = 8'h20;
  localparam logic [7:0] ADDR_SLOT_STATUS = 8'h24;
  localparam logic [7:0] ADDR_SLOT0_FIRST = 8'h28;
  localparam logic [7:0] ADDR_SLOT1_FIRST = 8'h2C;
  localparam logic [7:0] ADDR_DROPPED     = 8'h30;
  localparam logic [7:0] ADDR_CONTROL     = 8'h40;

  // ===========================================================================
  // Context register offsets
  // ===========================================================================

  localparam logic [7:0] ADDR_SUBMIT        = 8'h40;
  localparam logic [7:0] ADDR_SUBMIT_STATUS = 8'h44;
  localparam logic [7:0] ADDR_QUEUE         = 8'h48;
  localparam logic [7:0] ADDR_ABORT         = 8'h4C;
  localparam logic [7:0] ADDR_SETUP         = 8'h50;
  localparam logic [7:0] ADDR_RECORD_COUNT  = 8'h54;
  localparam logic [7:0] ADDR_TIMEOUT       = 8'h58;
  localparam logic [7:0] ADDR_CODE_PART     = 8'h5C;
  localparam logic [7:0] ADDR_SLOT_PART     = 8'h60;
  localparam logic [7:0] ADDR_WINDOW_FIRST  = 8'h64;
  localparam logic [7:0] ADDR_WINDOW_LAST   = 8'h68;
  localparam logic [7:0] ADDR_RING_BASE_LO  = 8'h6C;
  localparam logic [7:0] ADDR_RING_BASE_HI  = 8'h70;
  localparam logic [7:0] ADDR_RING_SIZE     = 8'h74;
  localparam logic [7:0] ADDR_RING_HEAD     = 8'h78;
  localparam logic [7:0] ADDR_RING_TAIL     = 8'h7C;
  localparam logic [7:0] ADDR_RING_ERROR    = 8'h80;
  localparam logic [7:0] ADDR_SLOT_COUNT    = 8'h84;
  localparam logic [7:0] ADDR_BIN_COUNT     = 8'h88;
  localparam logic [7:0] ADDR_HYPOTHESES    = 8'h8C;
  localparam logic [7:0] ADDR_ACCESSES      = 8'h90;

  // ===========================================================================
  // Record layout
  // ===========================================================================

  localparam int PHASE_FIELD_W = 14;

  function automatic logic [RECORD_WORDS-1:0][31:0] record_words(input sbk_record_t record);
    logic [ RECORD_WORDS-1:0][31:0] words;
    logic [PHASE_FIELD_W-1:0]       phase;
    words    = '0;
    words[0] = {record.retries, record.peak_count, record.status, record.job,
                6'b0, record.ctx};
    words[1] = {16'b0, record.fail_bin, record.bins_done};
    words[2] = record.noise_mean;
    words[3] = record.threshold;
    words[4] = record.above;
    words[5] = record.hypotheses;
    words[6] = record.accesses;
    for (int p = 0; p < PEAKS; p++) begin
      words[8+3*p]       = record.peaks[p].stat;
      phase              = '0;
      phase[PHASE_W-1:0] = record.peaks[p].phase;
      words[9+3*p]       = {8'b0, record.peaks[p].bin, 2'b0, phase};
      words[10+3*p]      = record.peaks[p].combination;
    end
    return words;
  endfunction

endpackage
