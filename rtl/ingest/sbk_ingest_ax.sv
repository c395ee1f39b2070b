// =============================================================================
// sbk_ingest_ax.sv : AXI4 snapshot reader, offload build
// =============================================================================

module sbk_ingest_ax
  import sbk_pkg::*;
  import sbk_wipe_pkg::kill_hits;
(
  input  logic          clk,
  input  logic          rst_n,
  sbk_axi_rd_if.master  axi,
  sbk_snap_if.ingest    snap,
  sbk_kill_if.sink      kill,
  sbk_error_if.source   error
);

  localparam int BURSTS        = 16;
  localparam int BURST_W       = $clog2(BURSTS);
  localparam int BEATS         = 16;                                // per burst
  localparam int BEAT_IDX_W    = $clog2(BEATS);
  localparam int BEAT_BYTES    = AXI_DATA_W / 8;
  localparam int BURST_BYTES   = BEATS * BEAT_BYTES;
  localparam int BURST_ADDR_W  = AXI_ADDR_W - $clog2(BURST_BYTES);
  localparam int REQUESTS      = 4;
  localparam int REQ_W         = $clog2(REQUESTS);
  localparam int QUIET_CYCLES  = 4096;
  localparam int QUIET_W       = $clog2(QUIET_CYCLES) + 1;
  localparam int LOW_W         = 24;                                // low part of base + first
  localparam int OUT_DEPTH     = 4;
  localparam int OUT_COUNT_W   = $clog2(OUT_DEPTH) + 1;
  localparam int BYTE_W        = 2 * SAMPLE_W;
  localparam int HALF_BITS     = INGEST_BEAT * BYTE_W;
  localparam int BURST_COUNT_W = SNAP_IDX_W - 7;

  localparam logic [7:0] AXI_LEN   = 8'(BEATS - 1);
  localparam logic [2:0] AXI_SIZE  = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_INCR  = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;                 // normal, bufferable

  // ===========================================================================
  // Reads issued before the core reset may still return, so for a while
  // after reset nothing is issued and every R beat is dropped.
  // ===========================================================================

  logic [QUIET_W-1:0]  quiet_count;
  logic                quiet;

  assign quiet = quiet_count != QUIET_W'(QUIET_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) quiet_count <= '0;
    else if (quiet) quiet_count <= quiet_count + 1'b1;
  end

  // ===========================================================================
  // Request table
  // ===========================================================================

  sbk_tag_t [REQUESTS-1:0]                  req_tag;
  logic [REQUESTS-1:0][SNAP_IDX_W-1:0]      req_first;
  logic [REQUESTS-1:0][SNAP_IDX_W-1:0]      req_count;
  logic [REQUESTS-1:0][AXI_ADDR_W-1:0]      req_base;
  logic [REQUESTS-1:0][AXI_ADDR_W-1:0]      req_start;     // byte address of the first sample
  logic [REQUESTS-1:0]                      req_ready_addr;
  logic [REQUESTS-1:0]                      req_killed;
  logic [REQUESTS-1:0]                      req_error;

  logic [REQ_W:0]      req_write;
  logic [REQ_W:0]      req_issue;                        // request whose bursts go out
  logic [REQ_W:0]      req_read;                         // request being delivered
  logic                req_push;
  logic                req_pop;
  logic [REQUESTS-1:0] kill_hit;

  assign snap.req_ready = rst_n && ((req_write - req_read) != (REQ_W + 1)'(REQUESTS));
  assign req_push       = snap.req_valid && snap.req_ready;

  always_comb begin
    for (int i = 0; i < REQUESTS; i++) begin
      kill_hit[i] = kill.valid && kill_hits(kill.tag, kill.whole_job, req_tag[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) begin
      req_tag[req_write[REQ_W-1:0]]   <= snap.req.tag;
      req_first[req_write[REQ_W-1:0]] <= snap.req.first;
      req_count[req_write[REQ_W-1:0]] <= snap.req.count;
      req_base[req_write[REQ_W-1:0]]  <= snap.req.base;
    end
  end

  // ===========================================================================
  // Burst issue
  // ===========================================================================

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_LOW,
    ISSUE_HIGH,
    ISSUE_RUN
  } issue_state_e;

  issue_state_e                 issue_state;
  logic [REQ_W-1:0]             issue_index;
  logic [LOW_W:0]               start_low;
  logic [AXI_ADDR_W-1:0]        start_addr;
  logic [BURST_ADDR_W-1:0]      burst_addr;
  logic [BURST_COUNT_W-1:0]     bursts_left;
  logic                         issue_killed;

  logic [BURST_W:0]             slot_alloc;
  logic [BURST_W:0]             slot_land;
  logic [BURST_W:0]             slot_free;
  logic [BURSTS-1:0][REQ_W-1:0] slot_req;
  logic                         slot_space;
  logic                         ar_done;

  assign issue_index  = req_issue[REQ_W-1:0];
  assign issue_killed = req_killed[issue_index] || kill_hit[issue_index];
  assign slot_space   = (slot_alloc - slot_free) != (BURST_W + 1)'(BURSTS);
  assign ar_done      = axi.arvalid && axi.arready;
  assign start_addr   = {req_base[issue_index][AXI_ADDR_W-1:LOW_W]
                         + (AXI_ADDR_W - LOW_W)'(start_low[LOW_W]),
                         start_low[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
      req_issue   <= '0;
      axi.arvalid <= 1'b0;
      slot_alloc  <= '0;
    end else begin
      if (ar_done) slot_alloc <= slot_alloc + 1'b1;

      case (issue_state)
        ISSUE_IDLE: begin
          if (req_issue != req_write) issue_state <= ISSUE_LOW;
        end

        ISSUE_LOW: begin
          issue_state <= ISSUE_HIGH;
        end

        ISSUE_HIGH: begin
          issue_state <= ISSUE_RUN;
        end

        ISSUE_RUN: begin
          if (axi.arvalid) begin
            if (axi.arready) begin
              axi.arvalid <= 1'b0;
              if (bursts_left == BURST_COUNT_W'(1)) begin
                req_issue   <= req_issue + 1'b1;
                issue_state <= ISSUE_IDLE;
              end
            end
          end else if (issue_killed) begin
            req_issue   <= req_issue + 1'b1;
            issue_state <= ISSUE_IDLE;
          end else if (!quiet && slot_space) begin
            axi.arvalid <= 1'b1;
          end
        end

        default: issue_state <= ISSUE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (issue_state)
      ISSUE_LOW: begin
        start_low <= {1'b0, req_base[issue_index][LOW_W-1:0]} + (LOW_W + 1)'(req_first[issue_index]);
      end

      ISSUE_HIGH: begin
        req_start[issue_index] <= start_addr;
        bursts_left            <= BURST_COUNT_W'(((SNAP_IDX_W + 1)'(start_low[7:0])
                                  + (SNAP_IDX_W + 1)'(req_count[issue_index])
                                  + (SNAP_IDX_W + 1)'(BURST_BYTES - 1)) >> 8);
      end

      ISSUE_RUN: begin
        if (ar_done) begin
          slot_req[slot_alloc[BURST_W-1:0]] <= issue_index;
          bursts_left                       <= bursts_left - 1'b1;
        end
      end

      default: ;
    endcase
  end

  // The read address is reset because it drives ARADDR while ARVALID is low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_addr <= '0;
    end else if (issue_state == ISSUE_HIGH) begin
      burst_addr <= start_addr[AXI_ADDR_W-1:AXI_ADDR_W-BURST_ADDR_W];
    end else if (issue_state == ISSUE_RUN && ar_done) begin
      burst_addr <= burst_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_ready_addr <= '0;
    end else begin
      if (req_push) req_ready_addr[req_write[REQ_W-1:0]] <= 1'b0;
      if (issue_state == ISSUE_HIGH) req_ready_addr[issue_index] <= 1'b1;
    end
  end

  assign axi.arid    = '0;
  assign axi.araddr  = {burst_addr, 8'h00};
  assign axi.arlen   = AXI_LEN;
  assign axi.arsize  = AXI_SIZE;
  assign axi.arburst = AXI_INCR;
  assign axi.arcache = AXI_CACHE;
  assign axi.arprot  = 3'b000;

  // ===========================================================================
  // Landing buffer, one region per burst in flight
  // ===========================================================================

  logic [BEAT_IDX_W-1:0]        land_beat;
  logic                         land;
  logic [REQ_W-1:0]             land_req;
  logic                         land_error;

  assign land       = axi.rvalid && axi.rready && !quiet && (slot_land != slot_alloc);
  assign land_req   = slot_req[slot_land[BURST_W-1:0]];
  assign land_error = land && axi.rresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.rready <= 1'b0;
      slot_land  <= '0;
      land_beat  <= '0;
    end else begin
      axi.rready <= 1'b1;
      if (land) begin
        land_beat <= land_beat + 1'b1;
        if (land_beat == BEAT_IDX_W'(BEATS - 1)) slot_land <= slot_land + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Error attribution, one report per request
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_killed  <= '0;
      req_error   <= '0;
      error.valid <= 1'b0;
    end else begin
      for (int i = 0; i < REQUESTS; i++) begin
        if (kill_hit[i]) req_killed[i] <= 1'b1;
      end
      if (req_push) begin
        req_killed[req_write[REQ_W-1:0]] <= 1'b0;
        req_error[req_write[REQ_W-1:0]]  <= 1'b0;
      end
      if (land_error) req_error[land_req] <= 1'b1;
      error.valid <= land_error && !req_error[land_req] && !req_killed[land_req] && !kill_hit[land_req];
    end
  end

  always_ff @(posedge clk) begin
    error.tag <= req_tag[land_req];
  end

  // ===========================================================================
  // Delivery, one half beat of eight samples per cycle
  // ===========================================================================

  logic [REQ_W-1:0]             read_index;
  logic                         read_loaded;             // position set up
  logic                         read_data_done;          // every sample issued
  logic                         read_ended;              // killed request closed
  logic [BEAT_IDX_W-1:0]        read_beat;
  logic                         read_half;
  logic [2:0]                   read_offset;
  logic [SNAP_IDX_W-1:0]        remaining;
  logic                         read_killed;
  logic                         slot_here;
  logic                         slot_landed;
  logic                         beat_landed;
  logic                         slot_mine;
  logic                         issue_past;
  logic [3:0]                   take;
  logic                         take_last;
  logic                         emit_data;
  logic                         emit_end;
  logic                         free_slot;
  logic                         credit;
  logic [OUT_COUNT_W-1:0]       occupancy;
  logic                         out_pop;

  assign read_index  = req_read[REQ_W-1:0];
  assign read_killed = req_killed[read_index] || kill_hit[read_index];
  assign slot_here   = slot_free != slot_alloc;
  assign slot_mine   = slot_here && (slot_req[slot_free[BURST_W-1:0]] == read_index);
  assign slot_landed = slot_free != slot_land;
  assign beat_landed = slot_landed || (read_beat < land_beat);
  assign issue_past  = req_issue != req_read;
  assign credit      = occupancy < OUT_COUNT_W'(OUT_DEPTH);

  always_comb begin
    logic [3:0] room;
    room      = 4'd8 - 4'(read_offset);
    take      = (remaining < SNAP_IDX_W'(room)) ? 4'(remaining) : room;
    take_last = remaining <= SNAP_IDX_W'(room);
  end

  assign emit_data = (req_read != req_write) && read_loaded && !read_killed
                  && !read_data_done && credit && slot_here && beat_landed;
  assign emit_end  = (req_read != req_write) && read_loaded && read_killed
                  && !read_data_done && !read_ended && credit;

  always_comb begin
    free_slot = 1'b0;
    req_pop   = 1'b0;
    if ((req_read != req_write) && read_loaded) begin
      if (read_killed) begin
        free_slot = slot_mine && slot_landed;
        req_pop   = !slot_mine && issue_past && (read_data_done || read_ended);
      end else if (read_data_done) begin
        free_slot = slot_landed;
        req_pop   = slot_landed;
      end else begin
        free_slot = emit_data && read_half && (read_beat == BEAT_IDX_W'(BEATS - 1)) && !take_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_write      <= '0;
      req_read       <= '0;
      slot_free      <= '0;
      read_loaded    <= 1'b0;
      read_data_done <= 1'b0;
      read_ended     <= 1'b0;
    end else begin
      if (req_push) req_write <= req_write + 1'b1;
      if (free_slot) slot_free <= slot_free + 1'b1;
      if (req_pop) begin
        req_read       <= req_read + 1'b1;
        read_loaded    <= 1'b0;
        read_data_done <= 1'b0;
        read_ended     <= 1'b0;
      end else if (!read_loaded) begin
        read_loaded <= (req_read != req_write) && req_ready_addr[read_index];
      end else begin
        if (emit_data && take_last) read_data_done <= 1'b1;
        if (emit_end) read_ended <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!read_loaded) begin
      read_beat   <= req_start[read_index][7:4];
      read_half   <= req_start[read_index][3];
      read_offset <= req_start[read_index][2:0];
      remaining   <= req_count[read_index];
    end else if (emit_data) begin
      read_half   <= !read_half;
      read_offset <= '0;
      remaining   <= remaining - SNAP_IDX_W'(take);
      if (read_half) read_beat <= read_beat + 1'b1;
    end
  end

  // ===========================================================================
  // Landing reads and beat assembly
  // ===========================================================================

  logic [AXI_DATA_W-1:0]        land_data;
  logic [1:0]                   pipe_valid;
  logic [1:0]                   pipe_zero;
  logic [1:0]                   pipe_half;
  logic [1:0][2:0]              pipe_offset;
  logic [1:0][3:0]              pipe_take;
  logic [1:0]                   pipe_last;
  logic [1:0]                   pipe_error;
  sbk_tag_t [1:0]               pipe_tag;

  sbk_ram_tp #(
    .WIDTH (AXI_DATA_W),
    .DEPTH (BURSTS * BEATS)
  ) u_landing (
    .clk     (clk),
    .wr_en   (land),
    .wr_addr ({slot_land[BURST_W-1:0], land_beat}),
    .wr_data (axi.rdata),
    .rd_en   (emit_data),
    .rd_addr ({slot_free[BURST_W-1:0], read_beat}),
    .rd_data (land_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[0], emit_data || emit_end};
  end

  always_ff @(posedge clk) begin
    pipe_zero   <= {pipe_zero[0], emit_end};
    pipe_half   <= {pipe_half[0], read_half};
    pipe_offset <= {pipe_offset[0], read_offset};
    pipe_take   <= {pipe_take[0], emit_end ? 4'd1 : take};
    pipe_last   <= {pipe_last[0], emit_end || take_last};
    pipe_error  <= {pipe_error[0], req_error[read_index]};
    pipe_tag    <= {pipe_tag[0], req_tag[read_index]};
  end

  logic [HALF_BITS-1:0]         half_data;
  logic [HALF_BITS-1:0]         aligned;

  assign half_data = pipe_half[1] ? land_data[AXI_DATA_W-1:HALF_BITS] : land_data[HALF_BITS-1:0];
  assign aligned   = pipe_zero[1] ? '0 : half_data >> (BYTE_W * 32'(pipe_offset[1]));

  localparam int OUT_W = $bits(sbk_tag_t) + HALF_BITS + 4 + 2;

  logic [OUT_W-1:0]             out_word;
  logic                         out_empty;
  logic                         out_full;

  sbk_stream_fifo #(
    .WIDTH (OUT_W),
    .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (pipe_valid[1] && !out_full),
    .push_data ({pipe_tag[1], aligned, pipe_take[1], pipe_last[1], pipe_error[1]}),
    .pop       (out_pop),
    .pop_data  (out_word),
    .empty     (out_empty),
    .full      (out_full)
  );

  assign snap.beat_valid = !out_empty;
  assign {snap.beat_tag, snap.beat_samples, snap.beat_count, snap.beat_last, snap.beat_error} = out_word;
  assign out_pop = snap.beat_valid && snap.beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) occupancy <= '0;
    else occupancy <= occupancy + OUT_COUNT_W'(emit_data || emit_end) - OUT_COUNT_W'(out_pop);
  end

endmodule
