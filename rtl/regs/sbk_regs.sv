// =============================================================================
// sbk_regs.sv : APB register map, contexts and result rings
// =============================================================================

module sbk_regs
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
#(
    parameter bit RECEIVER = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_n,
           sbk_apb_if.slave               apb,
           sbk_submit_if.regs             submit,
           sbk_code_if.regs               code,
           sbk_capture_if.regs            capture,
           sbk_record_if.sink             records,
           sbk_ctx_if.regs                contexts,
           sbk_axi_wr_if.master           axi_wr,
    output logic                [CTX-1:0] irq
);

  localparam int WORD_ADDR_W = 9;
  localparam int LAST_WORD = 324;
  localparam int DESC_IDX_W = $clog2(DESC_WORDS);
  localparam int STATUS_W = $bits(sbk_submit_e);
  localparam int PAGE_FIELD_W = AXI_ADDR_W - PAGE_W;
  localparam int RING_READ_WAIT = 2;
  localparam int RING_WAIT_W = $clog2(RING_READ_WAIT + 1);

  localparam logic [3:0] RING_WINDOW = 4'h1;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_HELD,
    APB_RING,
    APB_SUBMIT,
    APB_CAPTURE,
    APB_CODE
  } apb_state_e;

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
  logic             ring_hit;

  assign access        = apb.psel && apb.penable && !apb.pready;
  assign block_index   = apb.paddr[15:8];
  assign offset        = {apb.paddr[7:2], 2'b00};
  assign global_block  = block_index == 8'd0;
  assign context_block = block_index >= 8'd1 && block_index <= 8'(CTX);
  assign block_ctx     = CTX_W'(block_index - 8'd1);
  assign desc_hit      = context_block && offset[7:6] == 2'b00;
  assign ring_hit      = RECEIVER && apb.paddr[15:12] == RING_WINDOW;

  // ===========================================================================
  // Register state
  // ===========================================================================

  apb_state_e                                              apb_state;
  logic       [    CODE_SET_W-1:0]                         code_sel_set;
  logic       [   WORD_ADDR_W-1:0]                         code_sel_word;
  logic       [           CTX-1:0]                         irq_status;
  logic       [           CTX-1:0]                         irq_enable;
  logic                                                    irq_master;
  logic       [           CTX-1:0][  DESC_WORDS-1:0][31:0] desc_words;
  logic       [           CTX-1:0][    STATUS_W-1:0]       submit_status;
  logic       [           CTX-1:0][       JOB_W-1:0]       submit_job;
  logic       [         CTX_W-1:0]                         submit_ctx;

  // context setup
  logic       [           CTX-1:0][    WEIGHT_W-1:0]       weight;
  logic       [           CTX-1:0]                         high_priority;
  logic       [           CTX-1:0][   TIMEOUT_W-1:0]       timeout;
  logic       [           CTX-1:0][   CODE_SETS-1:0]       code_part;
  logic       [           CTX-1:0][             1:0]       slot_part;
  logic       [           CTX-1:0][PAGE_FIELD_W-1:0]       window_first;
  logic       [           CTX-1:0][PAGE_FIELD_W-1:0]       window_last;
  logic       [           CTX-1:0]                         abort_pending;

  // rings
  logic       [           CTX-1:0][ RING_BASE_W-1:0]       ring_base;
  logic       [           CTX-1:0][ RING_SIZE_W-1:0]       ring_size;
  logic       [           CTX-1:0][RING_COUNT_W-1:0]       ring_head;
  logic       [           CTX-1:0][RING_COUNT_W-1:0]       ring_tail;
  logic       [           CTX-1:0]                         ring_error;
  logic       [           CTX-1:0]                         ring_error_more;
  logic       [           CTX-1:0][       JOB_W-1:0]       ring_error_job;

  // counters
  logic       [           CTX-1:0][            31:0]       record_count;
  logic       [           CTX-1:0][            31:0]       slot_count;
  logic       [           CTX-1:0][            31:0]       bin_count;
  logic       [           CTX-1:0][            31:0]       hypotheses;
  logic       [           CTX-1:0][            31:0]       accesses;

  // ===========================================================================
  // Held decode
  // ===========================================================================

  // Reads and context-block writes complete one cycle after the decode is
  // registered, so the read mux and the write enables start from registers
  // rather than from the late APB inputs.
  logic                                                    held_global;
  logic                                                    held_context;
  logic                                                    held_desc;
  logic       [         CTX_W-1:0]                         held_ctx;
  logic       [               7:0]                         held_offset;
  logic                                                    held_write;
  logic       [    DESC_IDX_W-1:0]                         held_desc_index;
  logic       [RING_RX_ADDR_W-1:0]                         held_ring_addr;

  assign held_desc_index = held_offset[2+:DESC_IDX_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_global    <= 1'b0;
      held_context   <= 1'b0;
      held_desc      <= 1'b0;
      held_ctx       <= '0;
      held_offset    <= '0;
      held_write     <= 1'b0;
      held_ring_addr <= '0;
    end else if (access && apb_state == APB_IDLE) begin
      held_global    <= global_block;
      held_context   <= context_block;
      held_desc      <= desc_hit;
      held_ctx       <= block_ctx;
      held_offset    <= offset;
      held_write     <= apb.pwrite;
      held_ring_addr <= apb.paddr[2+:RING_RX_ADDR_W];
    end
  end

  // ===========================================================================
  // Ring occupancy
  // ===========================================================================

  // A ring is full when head - tail, modulo 2^16, is at least its size. The
  // test is an OR over the bits at and above log2 size, so no comparator
  // sits on the record start path. A tail write that moves the tail past the
  // head therefore leaves the ring full rather than empty.
  logic                               ring_busy;
  logic [CTX_W-1:0]                   ring_ctx;
  logic [  CTX-1:0][ RING_SIZE_W-1:0] size_used;
  logic [  CTX-1:0][RING_COUNT_W-1:0] entry_mask;
  logic [  CTX-1:0][RING_COUNT_W-1:0] occupancy;
  logic [  CTX-1:0][  RING_COUNT_W:0] occupancy_after;
  logic [  CTX-1:0]                   ring_full;
  logic [  CTX-1:0]                   room_after;
  logic [  CTX-1:0]                   parked;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      size_used[c] = ring_size[c];
      if (RECEIVER && ring_size[c] > RING_SIZE_W'(RING_RX_LOG2_MAX)) begin
        size_used[c] = RING_SIZE_W'(RING_RX_LOG2_MAX);
      end
      entry_mask[c] = ~({RING_COUNT_W{1'b1}} << size_used[c]);
      occupancy[c] = ring_head[c] - ring_tail[c];
      occupancy_after[c] = {1'b0, occupancy[c]} +
          (RING_COUNT_W + 1)'(ring_busy && ring_ctx == CTX_W'(c)) +
          (RING_COUNT_W + 1)'(parked[c]);
      ring_full[c] = |(occupancy[c] & ~entry_mask[c]);
      room_after[c] = !(|(occupancy_after[c] & ~{1'b0, entry_mask[c]}));
    end
  end

  // ===========================================================================
  // Ring writer
  // ===========================================================================

  logic [       CTX_W-1:0]       record_ctx;
  logic                          ring_start;
  logic                          ring_idle;
  logic                          ring_done;
  logic                          ring_failed;
  logic [RECORD_WORDS-1:0][31:0] ring_words;
  logic [RING_COUNT_W-1:0]       start_entry;
  logic                          ring_read;
  logic [            31:0]       ring_read_data;

  // A record offered in the cycle in which a ring register is written
  // waits a cycle, so that it sees the new tail, size and base.
  logic geometry_write;

  assign geometry_write = apb_state == APB_HELD && held_write && held_context &&
                          (held_offset == ADDR_RING_TAIL || held_offset == ADDR_RING_SIZE ||
                           held_offset == ADDR_RING_BASE_LO || held_offset == ADDR_RING_BASE_HI);

  // A record whose ring lost its room after its job ended (a RING_TAIL moved
  // back or a smaller RING_SIZE) is taken off the record port and parked, so
  // the records of the other contexts go on. It is written, ahead of the
  // port, once its ring has room again.
  sbk_record_t             park_record;
  logic        [  CTX-1:0] park_ready;
  logic                    park_any;
  logic        [CTX_W-1:0] park_pick;
  logic                    writer_free;
  logic                    commit_wait;
  logic                    park_start;
  logic                    port_start;
  logic                    park_take;
  logic        [CTX_W-1:0] start_ctx;
  logic                    ring_from_park;
  sbk_record_t             write_record;

  always_comb begin
    park_any  = 1'b0;
    park_pick = '0;
    for (int c = CTX - 1; c >= 0; c--) begin
      park_ready[c] = parked[c] && !ring_full[c];
      if (park_ready[c]) begin
        park_any  = 1'b1;
        park_pick = CTX_W'(c);
      end
    end
  end

  assign record_ctx   = records.record.ctx;
  assign writer_free  = ring_idle && !ring_busy && !commit_wait && !geometry_write;
  assign park_start   = writer_free && park_any;
  assign port_start   = writer_free && !park_any && records.valid && !parked[record_ctx] &&
                        !ring_full[record_ctx];
  assign park_take    = writer_free && !park_any && records.valid && !parked[record_ctx] &&
                        ring_full[record_ctx];
  assign ring_start   = park_start || port_start;
  assign start_ctx    = park_start ? park_pick : record_ctx;
  assign start_entry  = ring_head[start_ctx] & entry_mask[start_ctx];
  assign write_record = ring_from_park ? park_record : records.record;
  assign ring_words   = record_words(write_record);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_busy      <= 1'b0;
      ring_ctx       <= '0;
      ring_from_park <= 1'b0;
      parked         <= '0;
    end else begin
      if (ring_start) begin
        ring_busy      <= 1'b1;
        ring_ctx       <= start_ctx;
        ring_from_park <= park_start;
      end else if (ring_done) begin
        ring_busy <= 1'b0;
      end

      if (park_take) parked[record_ctx] <= 1'b1;
      if (park_start) parked[park_pick] <= 1'b0;
    end
  end

  sbk_regs_park u_park (
      .clk        (clk),
      .take       (park_take),
      .take_ctx   (record_ctx),
      .take_record(records.record),
      .read_ctx   (ring_ctx),
      .read_record(park_record)
  );

  if (RECEIVER) begin : g_ring_rx

    sbk_regs_ring_rx u_ring (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (ring_start),
        .ctx       (start_ctx),
        .entry     (start_entry[RING_RX_LOG2_MAX-1:0]),
        .words     (ring_words),
        .idle      (ring_idle),
        .done      (ring_done),
        .read_valid(ring_read),
        .read_addr (held_ring_addr),
        .read_data (ring_read_data)
    );

    assign ring_failed    = 1'b0;

    // Rings stay on chip
    assign axi_wr.awvalid = 1'b0;
    assign axi_wr.awid    = '0;
    assign axi_wr.awaddr  = '0;
    assign axi_wr.awlen   = '0;
    assign axi_wr.awsize  = '0;
    assign axi_wr.awburst = '0;
    assign axi_wr.awcache = '0;
    assign axi_wr.awprot  = '0;
    assign axi_wr.wvalid  = 1'b0;
    assign axi_wr.wdata   = '0;
    assign axi_wr.wstrb   = '0;
    assign axi_wr.wlast   = 1'b0;
    assign axi_wr.bready  = 1'b0;

    logic unused_write;
    assign unused_write = ^{axi_wr.awready, axi_wr.wready, axi_wr.bvalid, axi_wr.bid,
                            axi_wr.bresp, ring_base, start_entry[RING_COUNT_W-1:RING_RX_LOG2_MAX]};

  end else begin : g_ring_ax

    sbk_regs_ring_ax u_ring (
        .clk   (clk),
        .rst_n (rst_n),
        .axi   (axi_wr),
        .start (ring_start),
        .base  (ring_base[start_ctx]),
        .entry (start_entry[RING_ENTRY_W-1:0]),
        .words (ring_words),
        .idle  (ring_idle),
        .done  (ring_done),
        .failed(ring_failed)
    );

    assign ring_read_data = '0;

    logic unused_read;
    assign unused_read = ^{ring_read, held_ring_addr, start_entry[RING_COUNT_W-1:RING_ENTRY_W]};

  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [31:0] read_data;
  logic [31:0] build_word;
  logic [31:0] version_word;
  logic [31:0] status_word;
  logic [31:0] slot_status_word;
  logic [31:0] context_word;

  assign build_word = {15'b0, !RECEIVER, 8'(LOG2_W_MAX), 8'(LOG2_N)};
  assign version_word = {16'b0, VERSION_MAJOR, VERSION_MINOR};
  assign status_word = {
    15'b0, ring_busy, ring_full, ring_error, 3'b0, |submit.active, submit.active
  };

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
    context_word = '0;
    case (held_offset)
      ADDR_SUBMIT_STATUS:
      context_word = {16'b0, submit_job[held_ctx], 4'b0, submit_status[held_ctx]};
      ADDR_QUEUE:
      context_word = {
        25'b0,
        abort_pending[held_ctx],
        ring_error[held_ctx],
        submit.active[held_ctx],
        1'b0,
        submit.queued[held_ctx]
      };
      ADDR_SETUP: context_word = {23'b0, high_priority[held_ctx], 4'b0, weight[held_ctx]};
      ADDR_RECORD_COUNT: context_word = record_count[held_ctx];
      ADDR_TIMEOUT: context_word = 32'(timeout[held_ctx]);
      ADDR_CODE_PART: context_word = 32'(code_part[held_ctx]);
      ADDR_SLOT_PART: context_word = 32'(slot_part[held_ctx]);
      ADDR_WINDOW_FIRST: context_word = 32'(window_first[held_ctx]);
      ADDR_WINDOW_LAST: context_word = 32'(window_last[held_ctx]);
      ADDR_RING_BASE_LO: context_word = {ring_base[held_ctx][24:0], 7'b0};
      ADDR_RING_BASE_HI: context_word = 32'(ring_base[held_ctx][RING_BASE_W-1:25]);
      ADDR_RING_SIZE: context_word = 32'(ring_size[held_ctx]);
      ADDR_RING_HEAD: context_word = 32'(ring_head[held_ctx]);
      ADDR_RING_TAIL: context_word = 32'(ring_tail[held_ctx]);
      ADDR_RING_ERROR:
      context_word = {
        16'b0, ring_error_job[held_ctx], 6'b0, ring_error_more[held_ctx], ring_error[held_ctx]
      };
      ADDR_SLOT_COUNT: context_word = slot_count[held_ctx];
      ADDR_BIN_COUNT: context_word = bin_count[held_ctx];
      ADDR_HYPOTHESES: context_word = hypotheses[held_ctx];
      ADDR_ACCESSES: context_word = accesses[held_ctx];
      default: context_word = '0;
    endcase
  end

  always_comb begin
    read_data = '0;
    if (held_global) begin
      case (held_offset)
        ADDR_ID:          read_data = ID_VALUE;
        ADDR_BUILD:       read_data = build_word;
        ADDR_STATUS:      read_data = status_word;
        ADDR_CODE_SEL:    read_data = {7'b0, code_sel_word, 12'b0, code_sel_set};
        ADDR_IRQ_STATUS:  read_data = 32'(irq_status);
        ADDR_IRQ_ENABLE:  read_data = 32'(irq_enable);
        ADDR_VERSION:     read_data = version_word;
        ADDR_SLOT_STATUS: read_data = slot_status_word;
        ADDR_SLOT0_FIRST: read_data = RECEIVER ? capture.first[0] : '0;
        ADDR_SLOT1_FIRST: read_data = RECEIVER ? capture.first[1] : '0;
        ADDR_DROPPED:     read_data = RECEIVER ? capture.dropped : '0;
        ADDR_CONTROL:     read_data = {23'b0, irq_master, 8'b0};
        default:          read_data = '0;
      endcase
    end else if (held_desc) begin
      read_data = desc_words[held_ctx][held_desc_index];
    end else if (held_context) begin
      read_data = context_word;
    end
  end

  // ===========================================================================
  // Access sequencing
  // ===========================================================================

  logic                   write_submit;
  logic                   write_capture;
  logic                   write_code;
  logic                   code_refused;
  logic                   release_refused;
  logic                   partition_refused;
  logic                   capture_refused;
  logic                   held_access;
  logic [RING_WAIT_W-1:0] ring_wait;

  assign write_submit    = access && apb.pwrite && context_block && offset == ADDR_SUBMIT;
  assign write_capture   = access && apb.pwrite && global_block && offset == ADDR_CAPTURE;
  assign write_code      = access && apb.pwrite && global_block && offset == ADDR_CODE_DATA;
  assign held_access     = access && (!apb.pwrite || context_block);

  assign code_refused    = submit.code_busy[code_sel_set];
  assign release_refused = apb.pwdata[8] && |(apb.pwdata[1:0] & submit.slot_busy);

  // A release is not checked against the partition, so that a context can
  // still free its slots after its partition has been narrowed.
  assign partition_refused = !apb.pwdata[8] && |(apb.pwdata[1:0] & ~slot_part[apb.pwdata[5:4]]);
  assign capture_refused   = release_refused || partition_refused;

  assign ring_read       = apb_state == APB_RING && ring_wait == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state             <= APB_IDLE;
      ring_wait             <= '0;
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
            // A submission waits for an abort of its context still pending
            apb_state    <= APB_SUBMIT;
            submit.valid <= !abort_pending[block_ctx];
            submit_ctx   <= block_ctx;
          end else if (write_capture && RECEIVER && !capture_refused) begin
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
          end else if (access && !apb.pwrite && ring_hit) begin
            apb_state <= APB_RING;
            ring_wait <= '0;
          end else if (held_access) begin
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

        // The ring RAM returns data two cycles after the read
        APB_RING: begin
          ring_wait <= ring_wait + 1'b1;
          if (ring_wait == RING_WAIT_W'(RING_READ_WAIT)) begin
            apb_state  <= APB_IDLE;
            apb.pready <= 1'b1;
            apb.prdata <= ring_read_data;
          end
        end

        APB_SUBMIT: begin
          if (!submit.valid && !abort_pending[submit_ctx]) submit.valid <= 1'b1;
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
  // Global register writes
  // ===========================================================================

  logic           write_global;
  logic [CTX-1:0] counter_clear;

  assign write_global = access && apb.pwrite && apb_state == APB_IDLE && global_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_sel_set  <= '0;
      code_sel_word <= '0;
      irq_enable    <= '0;
      irq_master    <= 1'b1;
      counter_clear <= '0;
    end else begin
      counter_clear <= '0;

      if (write_global) begin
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
          ADDR_IRQ_ENABLE: irq_enable <= apb.pwdata[CTX-1:0];
          ADDR_CONTROL: begin
            counter_clear <= apb.pwdata[CTX-1:0];
            irq_master    <= apb.pwdata[8];
          end
          default: ;
        endcase
      end

      if (apb_state == APB_CODE && code.ready) code_sel_word <= code_sel_word + WORD_ADDR_W'(1);
    end
  end

  // ===========================================================================
  // Context register writes
  // ===========================================================================

  logic        write_context;
  logic [31:0] write_data;

  assign write_context = apb_state == APB_HELD && held_write && held_context;
  assign write_data    = apb.pwdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_words    <= '0;
      submit_status <= '0;
      submit_job    <= '0;
      high_priority <= '0;
      timeout       <= '0;
      window_first  <= '0;
      ring_base     <= '0;
      ring_size     <= '0;
      ring_tail     <= '0;
      for (int c = 0; c < CTX; c++) begin
        weight[c]      <= WEIGHT_W'(1);
        code_part[c]   <= '1;
        slot_part[c]   <= '1;
        window_last[c] <= '1;
      end
    end else begin
      if (write_context && held_desc) desc_words[held_ctx][held_desc_index] <= write_data;

      if (write_context) begin
        case (held_offset)
          ADDR_SETUP: begin
            weight[held_ctx]        <= write_data[WEIGHT_W-1:0];
            high_priority[held_ctx] <= write_data[8];
          end
          ADDR_TIMEOUT:      timeout[held_ctx] <= write_data[TIMEOUT_W-1:0];
          ADDR_CODE_PART:    code_part[held_ctx] <= write_data[CODE_SETS-1:0];
          ADDR_SLOT_PART:    slot_part[held_ctx] <= write_data[1:0];
          ADDR_WINDOW_FIRST: window_first[held_ctx] <= write_data[PAGE_FIELD_W-1:0];
          ADDR_WINDOW_LAST:  window_last[held_ctx] <= write_data[PAGE_FIELD_W-1:0];
          ADDR_RING_BASE_LO: ring_base[held_ctx][24:0] <= write_data[31:7];
          ADDR_RING_BASE_HI: ring_base[held_ctx][RING_BASE_W-1:25] <= write_data[RING_BASE_W-26:0];
          ADDR_RING_SIZE:    ring_size[held_ctx] <= write_data[RING_SIZE_W-1:0];
          ADDR_RING_TAIL:    ring_tail[held_ctx] <= write_data[RING_COUNT_W-1:0];
          default:           ;
        endcase
      end

      // submission answer
      if (apb_state == APB_SUBMIT && submit.done) begin
        submit_status[submit_ctx] <= STATUS_W'(submit.status);
        if (submit.status == SUBMIT_ACCEPTED) submit_job[submit_ctx] <= submit.job;
      end
    end
  end

  // ===========================================================================
  // Abort requests
  // ===========================================================================

  // Pending aborts are offered one at a time, lowest context first, and the
  // offer is held until the scheduler takes it.
  logic             abort_write;
  logic             abort_offer;
  logic [CTX_W-1:0] abort_offer_ctx;
  logic [CTX_W-1:0] abort_first;

  assign abort_write = write_context && held_offset == ADDR_ABORT;

  always_comb begin
    abort_first = '0;
    for (int c = CTX - 1; c >= 0; c--) if (abort_pending[c]) abort_first = CTX_W'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending   <= '0;
      abort_offer     <= 1'b0;
      abort_offer_ctx <= '0;
    end else begin
      if (abort_offer && contexts.abort_ready) begin
        abort_offer                    <= 1'b0;
        abort_pending[abort_offer_ctx] <= 1'b0;
      end else if (!abort_offer && |abort_pending) begin
        abort_offer     <= 1'b1;
        abort_offer_ctx <= abort_first;
      end

      if (abort_write) abort_pending[held_ctx] <= 1'b1;
    end
  end

  assign contexts.abort_valid = abort_offer;
  assign contexts.abort_ctx   = abort_offer_ctx;

  // ===========================================================================
  // Ring state, interrupts and counters
  // ===========================================================================

  logic           record_fire;
  logic [CTX-1:0] ring_room;
  logic [CTX-1:0] irq_clear;
  logic [CTX-1:0] error_clear;

  assign record_fire = ring_done;
  assign irq_clear   = write_global && offset == ADDR_IRQ_STATUS ? apb.pwdata[CTX-1:0] : '0;

  always_comb begin
    error_clear = '0;
    if (write_context && held_offset == ADDR_RING_ERROR && write_data[0]) begin
      error_clear[held_ctx] = 1'b1;
    end
  end

  // An event in the same cycle as its clear wins, so it is never lost. A
  // held context takes no new record, so its ring has no room.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head       <= '0;
      ring_error      <= '0;
      ring_error_more <= '0;
      ring_error_job  <= '0;
      ring_room       <= '0;
      irq_status      <= '0;
      irq             <= '0;
    end else begin
      ring_room       <= room_after & ~ring_error;
      ring_error      <= ring_error & ~error_clear;
      ring_error_more <= ring_error_more & ~error_clear;
      irq_status      <= irq_status & ~irq_clear;

      if (record_fire) begin
        irq_status[ring_ctx] <= 1'b1;
        if (ring_failed && ring_error[ring_ctx] && !error_clear[ring_ctx]) begin
          ring_error_more[ring_ctx] <= 1'b1;
        end else if (ring_failed) begin
          ring_error[ring_ctx]     <= 1'b1;
          ring_error_job[ring_ctx] <= write_record.job;
        end else begin
          ring_head[ring_ctx] <= ring_head[ring_ctx] + 1'b1;
        end
      end

      irq <= irq_status & irq_enable & {CTX{irq_master}};
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  sbk_regs_counters u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (counter_clear),
      .ring_start       (ring_start),
      .ring_busy        (ring_busy),
      .ring_ctx         (ring_ctx),
      .record_fire      (record_fire),
      .commit_wait      (commit_wait),
      .bins_done        (write_record.bins_done),
      .record_hypotheses(write_record.hypotheses),
      .record_accesses  (write_record.accesses),
      .slot_valid       (contexts.slot_valid),
      .slot_ctx         (contexts.slot_ctx),
      .record_count     (record_count),
      .slot_count       (slot_count),
      .bin_count        (bin_count),
      .hypotheses       (hypotheses),
      .accesses         (accesses)
  );

  assign records.ready      = (ring_done && !ring_from_park) || park_take;
  assign contexts.ring_room = ring_room;
  assign contexts.held      = ring_error;

  // ===========================================================================
  // Context setup
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      contexts.cfg[c].weight        = weight[c] == '0 ? WEIGHT_W'(1) : weight[c];
      contexts.cfg[c].high_priority = high_priority[c];
      contexts.cfg[c].timeout       = timeout[c];
      contexts.cfg[c].code_sets     = code_part[c];
      contexts.cfg[c].slots         = slot_part[c];
      contexts.cfg[c].window_first  = window_first[c];
      contexts.cfg[c].window_last   = window_last[c];
    end
  end

  // Strobes and protection are ignored, and accesses are word aligned
  logic unused_apb;
  assign unused_apb = ^{apb.pstrb, apb.pprot, apb.paddr[1:0]};

endmodule
