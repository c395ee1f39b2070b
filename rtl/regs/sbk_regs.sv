// =============================================================================
// sbk_regs.sv : APB register map, submissions and records
// =============================================================================

module sbk_regs
  import sbk_pkg::*;
#(
    parameter bit RECEIVER = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
           sbk_apb_if.slave              apb,
           sbk_submit_if.regs            submit,
           sbk_code_if.regs              code,
           sbk_capture_if.regs           capture,
           sbk_record_if.sink            records,
           sbk_ctx_if.regs               contexts,
           sbk_axi_wr_if.master          axi_wr,
    output logic               [CTX-1:0] irq
);

  localparam logic [31:0] ID_VALUE = 32'h5342_4B41;
  localparam int WORD_ADDR_W = 9;
  localparam int LAST_WORD = 324;
  localparam int DESC_IDX_W = $clog2(DESC_WORDS);
  localparam int REC_IDX_W = $clog2(RECORD_WORDS);
  localparam int STATUS_W = $bits(sbk_submit_e);
  localparam int PHASE_FIELD_W = 14;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam logic [7:0] ADDR_ID = 8'h00;
  localparam logic [7:0] ADDR_BUILD = 8'h04;
  localparam logic [7:0] ADDR_STATUS = 8'h08;
  localparam logic [7:0] ADDR_CODE_SEL = 8'h0C;
  localparam logic [7:0] ADDR_CODE_DATA = 8'h10;
  localparam logic [7:0] ADDR_IRQ_STATUS = 8'h14;
  localparam logic [7:0] ADDR_IRQ_ENABLE = 8'h18;
  localparam logic [7:0] ADDR_CAPTURE = 8'h20;
  localparam logic [7:0] ADDR_SLOT_STATUS = 8'h24;
  localparam logic [7:0] ADDR_SLOT0_FIRST = 8'h28;
  localparam logic [7:0] ADDR_SLOT1_FIRST = 8'h2C;
  localparam logic [7:0] ADDR_DROPPED = 8'h30;

  localparam logic [7:0] ADDR_SUBMIT = 8'h40;
  localparam logic [7:0] ADDR_SUBMIT_STATUS = 8'h44;
  localparam logic [7:0] ADDR_QUEUE = 8'h48;
  localparam logic [7:0] ADDR_RECORD_COUNT = 8'h54;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_HELD,
    APB_SUBMIT,
    APB_CAPTURE,
    APB_CODE
  } apb_state_e;

  // ===========================================================================
  // Record layout
  // ===========================================================================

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

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic             access;
  logic [      7:0] block_index;
  logic [      7:0] offset;
  logic             global_block;
  logic             context_block;
  logic [CTX_W-1:0] block_ctx;
  logic             desc_hit;
  logic             record_hit;

  assign access        = apb.psel && apb.penable && !apb.pready;
  assign block_index   = apb.paddr[15:8];
  assign offset        = {apb.paddr[7:2], 2'b00};
  assign global_block  = block_index == 8'd0;
  assign context_block = block_index >= 8'd1 && block_index <= 8'(CTX);
  assign block_ctx     = CTX_W'(block_index - 8'd1);
  assign desc_hit      = context_block && offset[7:6] == 2'b00;
  assign record_hit    = context_block && offset[7];

  // ===========================================================================
  // Register state
  // ===========================================================================

  apb_state_e                                          apb_state;
  logic        [ CODE_SET_W-1:0]                       code_sel_set;
  logic        [WORD_ADDR_W-1:0]                       code_sel_word;
  logic        [        CTX-1:0]                       irq_status;
  logic        [        CTX-1:0]                       irq_enable;
  logic        [        CTX-1:0][DESC_WORDS-1:0][31:0] desc_words;
  logic        [        CTX-1:0][  STATUS_W-1:0]       submit_status;
  logic        [        CTX-1:0][     JOB_W-1:0]       submit_job;
  logic        [        CTX-1:0][          31:0]       record_count;
  sbk_record_t [        CTX-1:0]                       record_last;
  logic                                                record_ready;
  logic        [      CTX_W-1:0]                       submit_ctx;

  // ===========================================================================
  // Held decode
  // ===========================================================================

  // Reads and descriptor writes complete one cycle after the decode is
  // registered, so the read mux and the descriptor write enables start from
  // registers rather than from the late APB inputs.
  logic                                                held_global;
  logic                                                held_context;
  logic                                                held_desc;
  logic                                                held_record;
  logic        [      CTX_W-1:0]                       held_ctx;
  logic        [            7:0]                       held_offset;
  logic                                                held_write;
  logic        [ DESC_IDX_W-1:0]                       held_desc_index;
  logic        [  REC_IDX_W-1:0]                       held_record_index;

  assign held_desc_index   = held_offset[2+:DESC_IDX_W];
  assign held_record_index = held_offset[2+:REC_IDX_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_global  <= 1'b0;
      held_context <= 1'b0;
      held_desc    <= 1'b0;
      held_record  <= 1'b0;
      held_ctx     <= '0;
      held_offset  <= '0;
      held_write   <= 1'b0;
    end else if (access && apb_state == APB_IDLE) begin
      held_global  <= global_block;
      held_context <= context_block;
      held_desc    <= desc_hit;
      held_record  <= record_hit;
      held_ctx     <= block_ctx;
      held_offset  <= offset;
      held_write   <= apb.pwrite;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [            31:0]       read_data;
  logic [            31:0]       build_word;
  logic [            31:0]       slot_status_word;
  logic [RECORD_WORDS-1:0][31:0] ctx_record_words;

  assign build_word = {15'b0, !RECEIVER, 8'(LOG2_W_MAX), 8'(LOG2_N)};
  assign ctx_record_words = record_words(record_last[held_ctx]);

  always_comb begin
    slot_status_word = '0;
    if (RECEIVER) begin
      slot_status_word = {
        22'b0,
        capture.linked,
        capture.joined,
        capture.owner[1],
        capture.state[1],
        capture.owner[0],
        capture.state[0]
      };
    end
  end

  always_comb begin
    read_data = '0;
    if (held_global) begin
      case (held_offset)
        ADDR_ID:          read_data = ID_VALUE;
        ADDR_BUILD:       read_data = build_word;
        ADDR_STATUS:      read_data = {27'b0, |submit.active, submit.active};
        ADDR_CODE_SEL:    read_data = {7'b0, code_sel_word, 12'b0, code_sel_set};
        ADDR_IRQ_STATUS:  read_data = 32'(irq_status);
        ADDR_IRQ_ENABLE:  read_data = 32'(irq_enable);
        ADDR_SLOT_STATUS: read_data = slot_status_word;
        ADDR_SLOT0_FIRST: read_data = RECEIVER ? capture.first[0] : '0;
        ADDR_SLOT1_FIRST: read_data = RECEIVER ? capture.first[1] : '0;
        ADDR_DROPPED:     read_data = RECEIVER ? capture.dropped : '0;
        default:          read_data = '0;
      endcase
    end else if (held_desc) begin
      read_data = desc_words[held_ctx][held_desc_index];
    end else if (held_record) begin
      read_data = ctx_record_words[held_record_index];
    end else if (held_context) begin
      case (held_offset)
        ADDR_SUBMIT_STATUS:
        read_data = {16'b0, submit_job[held_ctx], 4'b0, submit_status[held_ctx]};
        ADDR_QUEUE: read_data = {27'b0, submit.active[held_ctx], 1'b0, submit.queued[held_ctx]};
        ADDR_RECORD_COUNT: read_data = record_count[held_ctx];
        default: read_data = '0;
      endcase
    end
  end

  // ===========================================================================
  // Access sequencing
  // ===========================================================================

  logic write_submit;
  logic write_capture;
  logic write_code;
  logic code_refused;
  logic release_refused;

  assign write_submit  = access && apb.pwrite && context_block && offset == ADDR_SUBMIT;
  assign write_capture = access && apb.pwrite && global_block && offset == ADDR_CAPTURE;
  assign write_code    = access && apb.pwrite && global_block && offset == ADDR_CODE_DATA;

  assign code_refused    = submit.code_busy[code_sel_set];
  assign release_refused = apb.pwdata[8] && |(apb.pwdata[1:0] & submit.slot_busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state             <= APB_IDLE;
      apb.pready            <= 1'b0;
      apb.prdata            <= '0;
      apb.pslverr           <= 1'b0;
      submit.valid          <= 1'b0;
      submit_ctx            <= '0;
      capture.valid         <= 1'b0;
      capture.release_slots <= 1'b0;
      capture.ctx           <= '0;
      capture.slots         <= '0;
      code.valid            <= 1'b0;
      code.set              <= '0;
      code.word             <= '0;
      code.data             <= '0;
    end else begin
      apb.pready  <= 1'b0;
      apb.pslverr <= 1'b0;

      case (apb_state)
        APB_IDLE: begin
          // Cleared at the start of any write, so that no decode reaches PRDATA
          if (access && apb.pwrite) apb.prdata <= '0;

          if (write_submit) begin
            apb_state    <= APB_SUBMIT;
            submit.valid <= 1'b1;
            submit_ctx   <= block_ctx;
          end else if (write_capture && RECEIVER && !release_refused) begin
            apb_state             <= APB_CAPTURE;
            capture.valid         <= 1'b1;
            capture.release_slots <= apb.pwdata[8];
            capture.ctx           <= apb.pwdata[5:4];
            capture.slots         <= apb.pwdata[1:0];
          end else if (write_code && !code_refused &&
                       code_sel_word <= WORD_ADDR_W'(LAST_WORD)) begin
            apb_state  <= APB_CODE;
            code.valid <= 1'b1;
            code.set   <= code_sel_set;
            code.word  <= code_sel_word;
            code.data  <= apb.pwdata;
          end else if (access && (!apb.pwrite || desc_hit)) begin
            apb_state <= APB_HELD;
          end else if (access) begin
            apb.pready  <= 1'b1;
            apb.pslverr <= (write_capture) || (write_code && code_refused);
          end
        end

        APB_HELD: begin
          apb_state  <= APB_IDLE;
          apb.pready <= 1'b1;
          apb.prdata <= held_write ? '0 : read_data;
        end

        APB_SUBMIT: begin
          if (submit.done) begin
            apb_state    <= APB_IDLE;
            submit.valid <= 1'b0;
            apb.pready   <= 1'b1;
            apb.prdata   <= '0;
            apb.pslverr  <= submit.status != SUBMIT_ACCEPTED;
          end
        end

        APB_CAPTURE: begin
          if (capture.done) begin
            apb_state     <= APB_IDLE;
            capture.valid <= 1'b0;
            apb.pready    <= 1'b1;
            apb.prdata    <= '0;
            apb.pslverr   <= capture.refused;
          end
        end

        default: begin
          if (code.ready) begin
            apb_state  <= APB_IDLE;
            code.valid <= 1'b0;
            apb.pready <= 1'b1;
            apb.prdata <= '0;
          end
        end
      endcase
    end
  end

  assign submit.ctx   = submit_ctx;
  assign submit.words = desc_words[submit_ctx];

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic write_plain;
  logic record_fire;

  assign write_plain = access && apb.pwrite && apb_state == APB_IDLE;
  assign record_fire = records.valid && record_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_sel_set  <= '0;
      code_sel_word <= '0;
      irq_status    <= '0;
      irq_enable    <= '0;
      desc_words    <= '0;
      submit_status <= '0;
      submit_job    <= '0;
      record_count  <= '0;
      record_last   <= '0;
      record_ready  <= 1'b0;
    end else begin
      record_ready <= 1'b1;

      // global registers
      if (write_plain && global_block) begin
        case (offset)
          ADDR_CODE_SEL: begin
            code_sel_set  <= apb.pwdata[CODE_SET_W-1:0];
            code_sel_word <= apb.pwdata[16+:WORD_ADDR_W];
          end
          ADDR_CODE_DATA: begin
            if (!code_refused && code_sel_word > WORD_ADDR_W'(LAST_WORD)) begin
              code_sel_word <= code_sel_word + WORD_ADDR_W'(1);
            end
          end
          ADDR_IRQ_STATUS: irq_status <= irq_status & ~apb.pwdata[CTX-1:0];
          ADDR_IRQ_ENABLE: irq_enable <= apb.pwdata[CTX-1:0];
          default: ;
        endcase
      end

      if (apb_state == APB_CODE && code.ready) code_sel_word <= code_sel_word + WORD_ADDR_W'(1);

      // descriptor staging
      if (apb_state == APB_HELD && held_write && held_desc) begin
        desc_words[held_ctx][held_desc_index] <= apb.pwdata;
      end

      // submission answer
      if (apb_state == APB_SUBMIT && submit.done) begin
        submit_status[submit_ctx] <= STATUS_W'(submit.status);
        if (submit.status == SUBMIT_ACCEPTED) submit_job[submit_ctx] <= submit.job;
      end

      // records
      if (record_fire) begin
        record_last[records.record.ctx]  <= records.record;
        record_count[records.record.ctx] <= record_count[records.record.ctx] + 32'd1;
        irq_status[records.record.ctx]   <= 1'b1;
      end
    end
  end

  // Strobes and protection are ignored, and accesses are word aligned
  logic unused_apb;
  assign unused_apb    = ^{apb.pstrb, apb.pprot, apb.paddr[1:0]};

  assign records.ready = record_ready;
  assign irq           = irq_status & irq_enable;

  // ===========================================================================
  // Context setup and rings
  // ===========================================================================

  // Every context has the default setup and keeps its most recent record in
  // registers, so no ring write is issued.
  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      contexts.cfg[c]               = '0;
      contexts.cfg[c].weight        = WEIGHT_W'(1);
      contexts.cfg[c].code_sets     = '1;
      contexts.cfg[c].slots         = '1;
      contexts.cfg[c].window_last   = '1;
    end
  end

  assign contexts.abort_valid = 1'b0;
  assign contexts.abort_ctx   = '0;
  assign contexts.ring_room   = '1;
  assign contexts.held        = '0;

  assign axi_wr.awvalid       = 1'b0;
  assign axi_wr.awid          = '0;
  assign axi_wr.awaddr        = '0;
  assign axi_wr.awlen         = '0;
  assign axi_wr.awsize        = '0;
  assign axi_wr.awburst       = '0;
  assign axi_wr.awcache       = '0;
  assign axi_wr.awprot        = '0;
  assign axi_wr.wvalid        = 1'b0;
  assign axi_wr.wdata         = '0;
  assign axi_wr.wstrb         = '0;
  assign axi_wr.wlast         = 1'b0;
  assign axi_wr.bready        = 1'b1;

  logic unused_rings;
  assign unused_rings = ^{contexts.abort_ready, contexts.slot_valid, contexts.slot_ctx,
                          axi_wr.awready, axi_wr.wready, axi_wr.bvalid, axi_wr.bid,
                          axi_wr.bresp};

endmodule
