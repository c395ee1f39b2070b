// =============================================================================
// sbk_regs_ring_ax.sv : result ring writer over AXI4
// =============================================================================

module sbk_regs_ring_ax
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
           sbk_axi_wr_if.master                          axi,
    input  logic                                         start,
    input  logic                [ RING_BASE_W-1:0]       base,
    input  logic                [RING_ENTRY_W-1:0]       entry,
    input  logic                [RECORD_WORDS-1:0][31:0] words,
    output logic                                         idle,
    output logic                                         done,
    output logic                                         failed
);

  localparam int BEATS = RING_RECORD_BYTES / (AXI_DATA_W / 8);
  localparam int BEAT_W = $clog2(BEATS);
  localparam int BEAT_WORDS = AXI_DATA_W / 32;
  localparam int QUIET_CYCLES = 4096;
  localparam int QUIET_W = $clog2(QUIET_CYCLES) + 1;

  localparam logic [7:0] AXI_LEN = 8'(BEATS - 1);
  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, bufferable

  typedef enum logic [2:0] {
    WRITER_IDLE,
    WRITER_LOW,
    WRITER_ADDR,
    WRITER_SEND,
    WRITER_RESP,
    WRITER_DONE
  } writer_state_e;

  // ===========================================================================
  // Quiet period after reset
  // ===========================================================================

  // Responses to bursts issued before a core reset may still arrive, so no
  // burst is issued and every response is taken and dropped for a while.
  logic [QUIET_W-1:0] quiet_count;
  logic               quiet;

  assign quiet = quiet_count != QUIET_W'(QUIET_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) quiet_count <= '0;
    else if (quiet) quiet_count <= quiet_count + 1'b1;
  end

  // ===========================================================================
  // Burst sequencing
  // ===========================================================================

  writer_state_e                                    state;
  logic                                             address_sent;
  logic                                             data_sent;
  logic          [      BEAT_W-1:0]                 beat;
  logic          [ RING_BASE_W-1:0]                 entry_base;
  logic          [RING_ENTRY_W-1:0]                 entry_index;
  logic          [  RING_ENTRY_W:0]                 low_sum;
  logic                                             aw_fire;
  logic                                             w_fire;
  logic                                             b_fire;
  logic          [       BEATS-1:0][AXI_DATA_W-1:0] beat_data;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire  = axi.wvalid && axi.wready;
  assign b_fire  = axi.bvalid && axi.bready;

  // Word 4b + i of the record is byte lane 4i of beat b
  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      for (int i = 0; i < BEAT_WORDS; i++) beat_data[b][32*i+:32] = words[BEAT_WORDS*b+i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= WRITER_IDLE;
      address_sent <= 1'b0;
      data_sent    <= 1'b0;
      beat         <= '0;
      entry_base   <= '0;
      entry_index  <= '0;
      low_sum      <= '0;
      axi.awvalid  <= 1'b0;
      axi.awaddr   <= '0;
      axi.wvalid   <= 1'b0;
      axi.wdata    <= '0;
      axi.wlast    <= 1'b0;
      axi.bready   <= 1'b0;
      failed       <= 1'b0;
    end else begin
      axi.bready <= 1'b1;

      case (state)
        WRITER_IDLE: begin
          // The entry is taken every idle cycle, so only the state waits
          // on the start decision
          entry_base  <= base;
          entry_index <= entry;
          if (start) state <= WRITER_LOW;
        end

        // The entry add is split at the index width over two cycles, so
        // the upper part is an increment by the low carry
        WRITER_LOW: begin
          state   <= WRITER_ADDR;
          low_sum <= {1'b0, entry_base[RING_ENTRY_W-1:0]} + {1'b0, entry_index};
        end

        WRITER_ADDR: begin
          state <= WRITER_SEND;
          address_sent <= 1'b0;
          data_sent <= 1'b0;
          beat <= '0;
          axi.awvalid <= 1'b1;
          axi.awaddr <= {
            entry_base[RING_BASE_W-1:RING_ENTRY_W] + (RING_BASE_W - RING_ENTRY_W)'(low_sum[RING_ENTRY_W]),
            low_sum[RING_ENTRY_W-1:0],
            RING_ENTRY_SHIFT'(0)
          };
          axi.wvalid <= 1'b1;
          axi.wdata <= beat_data[0];
          axi.wlast <= BEATS == 1;
        end

        // The address and data channels run independently, so a slave may
        // take either first without a deadlock.
        WRITER_SEND: begin
          if (aw_fire) begin
            axi.awvalid  <= 1'b0;
            address_sent <= 1'b1;
          end

          if (w_fire) begin
            beat <= beat + 1'b1;
            if (axi.wlast) begin
              axi.wvalid <= 1'b0;
              axi.wlast  <= 1'b0;
              data_sent  <= 1'b1;
            end else begin
              axi.wdata <= beat_data[beat+1'b1];
              axi.wlast <= beat == BEAT_W'(BEATS - 2);
            end
          end

          if ((address_sent || aw_fire) && (data_sent || (w_fire && axi.wlast))) begin
            state <= WRITER_RESP;
          end
        end

        WRITER_RESP: begin
          if (b_fire) begin
            state  <= WRITER_DONE;
            failed <= axi.bresp[1];
          end
        end

        default: begin
          state  <= WRITER_IDLE;
          failed <= 1'b0;
        end
      endcase
    end
  end

  assign idle = state == WRITER_IDLE && !quiet;
  assign done = state == WRITER_DONE;

  // ===========================================================================
  // Fixed burst fields
  // ===========================================================================

  assign axi.awid    = '0;
  assign axi.awlen   = AXI_LEN;
  assign axi.awsize  = AXI_SIZE;
  assign axi.awburst = AXI_INCR;
  assign axi.awcache = AXI_CACHE;
  assign axi.awprot  = 3'b000;
  assign axi.wstrb   = '1;

  // Every burst uses ID 0, and a response is taken only after both of its
  // channels have finished, so its ID adds nothing. BRESP[1] alone tells
  // SLVERR and DECERR from OKAY.
  logic unused_response;
  assign unused_response = ^{axi.bid, axi.bresp[0]};

endmodule
