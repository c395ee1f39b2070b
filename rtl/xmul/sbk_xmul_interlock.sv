// =============================================================================
// sbk_xmul_interlock.sv : combiner interlock, overflow and bin ends
// =============================================================================

module sbk_xmul_interlock
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  sbk_kill_if.sink kill,

  // combiner side
  input  logic     [PHASE_W:0] read_count,
  input  logic                 read_all,
  output logic                 end_valid,
  input  logic                 end_ready,
  output sbk_tag_t             end_tag,
  output logic                 end_overflow,
  output logic                 end_killed,

  // pending bin header
  input  logic                 hdr_pending,
  input  sbk_tag_t             hdr_tag,
  input  logic                 hdr_full,
  input  logic                 hdr_load,
  input  logic     [PHASE_W:0] hdr_length,
  input  logic                 hdr_ready,
  output logic                 hdr_valid,
  output logic                 hdr_taken,

  // output side events
  input sbk_tag_t        write_tag,
  input logic            wrote,
  input sbk_tag_t        wrote_tag,
  input logic            frame_done,
  input sbk_tag_t        done_tag,
  input sbk_frame_kind_e done_kind,
  input logic            done_killed,
  input logic            done_slot_first,
  input logic            done_final,
  input logic            done_parity,
  input logic            done_safe,
  input logic            done_overflow,

  // write permission
  output logic             previous_open,
  output logic             previous_same_job,
  output logic [PHASE_W:0] previous_read
);

  localparam int OPEN_DEPTH = 4;
  localparam int VIEW_DEPTH = 2;
  localparam int OPEN_PTR_W = $clog2(OPEN_DEPTH);

  typedef struct packed {
    sbk_tag_t tag;
    logic     done;
    logic     killed;
    logic     overflow;
  } open_bin_t;

  // combiner view, oldest first
  logic      [VIEW_DEPTH-1:0]            view_valid;
  sbk_tag_t  [VIEW_DEPTH-1:0]            view_tag;
  logic      [VIEW_DEPTH-1:0][PHASE_W:0] view_length;
  logic      [     PHASE_W:0]            view_seen;
  logic      [     PHASE_W:0]            read_count_q;

  // overflow per slot parity
  logic      [           1:0]            slot_overflow;

  // header release
  logic                                  taken_valid;
  logic      [     CTX_W-1:0]            taken_ctx;
  logic      [     JOB_W-1:0]            taken_job;
  logic                                  taken_noise;
  logic                                  hdr_first_of_job;
  logic                                  hdr_released;
  logic                                  open_others;

  // bins the combiner has seen and that still need a bin end
  open_bin_t                             open_bin         [OPEN_DEPTH];
  logic      [  OPEN_PTR_W:0]            open_write;
  logic      [  OPEN_PTR_W:0]            open_read;
  logic                                  open_empty;
  open_bin_t                             open_head;
  logic                                  hdr_listed;
  logic                                  wrote_listed;
  logic                                  open_push;
  sbk_tag_t                              open_push_tag;
  logic                                  end_send;
  logic                                  counts_overflow;

  // ===========================================================================
  // Bins open in the combiner
  // ===========================================================================

  // The combiner opens a bin when it takes its header and closes it after
  // its last phase, and read_count belongs to the oldest open bin. A close
  // shows as read_all, as the count reaching the bin length, or as the count
  // falling when the next open bin takes over.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q <= '0;
      view_valid   <= '0;
      view_seen    <= '0;
    end else begin
      logic     [VIEW_DEPTH-1:0]            valid;
      sbk_tag_t [VIEW_DEPTH-1:0]            tag;
      logic     [VIEW_DEPTH-1:0][PHASE_W:0] length;
      logic     [     PHASE_W:0]            seen;
      valid  = view_valid;
      tag    = view_tag;
      length = view_length;
      seen   = view_seen;

      read_count_q <= read_count;

      if (read_all) begin
        valid = '0;
      end else if (valid[0] && ((read_count < seen) || (read_count >= length[0]))) begin
        valid[0]  = valid[1];
        tag[0]    = tag[1];
        length[0] = length[1];
        valid[1]  = 1'b0;
        seen      = read_count;
      end else if (read_count > seen) begin
        seen = read_count;
      end

      if (hdr_taken) begin
        if (!valid[0]) begin
          valid[0]  = 1'b1;
          tag[0]    = hdr_tag;
          length[0] = hdr_length;
          seen      = '0;
        end else begin
          valid[1]  = 1'b1;
          tag[1]    = hdr_tag;
          length[1] = hdr_length;
        end
      end

      view_valid  <= valid;
      view_tag    <= tag;
      view_length <= length;
      view_seen   <= seen;
    end
  end

  assign previous_open = view_valid[0] && (view_tag[0] != write_tag);
  assign previous_same_job = (view_tag[0].ctx == write_tag.ctx) && (view_tag[0].job == write_tag.job)
                          && !view_tag[0].noise && !write_tag.noise;
  assign previous_read = read_count_q;

  // ===========================================================================
  // Header release
  // ===========================================================================

  // The first header of a job waits until the combiner has read every bin
  // before it. Its own acceptance then shows that the previous job is done,
  // because read_all stays low once this bin is open. Every full-code-space
  // header waits in the same way.
  assign hdr_taken = hdr_valid && hdr_ready;
  assign hdr_first_of_job = !taken_valid || hdr_tag.noise || taken_noise || hdr_full
                         || (hdr_tag.ctx != taken_ctx) || (hdr_tag.job != taken_job);
  assign hdr_valid = hdr_pending && (!hdr_first_of_job || hdr_released);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid  <= 1'b0;
      hdr_released <= 1'b0;
    end else begin
      if (hdr_taken) taken_valid <= 1'b1;
      if (hdr_taken) begin
        hdr_released <= 1'b0;
      end else if (hdr_pending && read_all && !open_others) begin
        hdr_released <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_taken) begin
      taken_ctx   <= hdr_tag.ctx;
      taken_job   <= hdr_tag.job;
      taken_noise <= hdr_tag.noise;
    end
  end

  // ===========================================================================
  // Overflow flags
  // ===========================================================================

  assign counts_overflow = (done_kind == FRAME_SIGNAL) || done_kind[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_overflow <= '0;
    end else if (frame_done) begin
      if (done_slot_first) begin
        slot_overflow[done_parity] <= !done_killed && counts_overflow && done_overflow;
      end else if (!done_killed && counts_overflow && done_overflow) begin
        slot_overflow[done_parity] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Open bins
  // ===========================================================================

  assign open_empty = open_write == open_read;
  assign open_head  = open_bin[open_read[OPEN_PTR_W-1:0]];

  // A bin enters with its header or its first write, whichever comes first.
  always_comb begin
    logic [OPEN_PTR_W:0] used;
    used         = open_write - open_read;
    hdr_listed   = 1'b0;
    wrote_listed = 1'b0;
    for (int e = 0; e < OPEN_DEPTH; e++) begin
      logic [OPEN_PTR_W-1:0] age;
      age = OPEN_PTR_W'(e) - open_read[OPEN_PTR_W-1:0];
      if ((OPEN_PTR_W + 1)'(age) < used) begin
        if (open_bin[e].tag == hdr_tag) hdr_listed = 1'b1;
        if (open_bin[e].tag == wrote_tag) wrote_listed = 1'b1;
      end
    end
  end

  always_comb begin
    open_push     = 1'b0;
    open_push_tag = hdr_tag;
    if (hdr_load && !hdr_listed) begin
      open_push = 1'b1;
    end else if (wrote && !wrote_listed) begin
      open_push     = 1'b1;
      open_push_tag = wrote_tag;
    end
  end

  // The bin end follows the header, so a killed bin whose header still waits
  // keeps its end back.
  assign open_others = !open_empty && (open_head.tag != hdr_tag);

  assign end_send = !open_empty && (open_head.done || open_head.killed)
                 && !(hdr_pending && (hdr_tag == open_head.tag))
                 && (!end_valid || end_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_write <= '0;
      open_read  <= '0;
    end else begin
      if (open_push) open_write <= open_write + 1'b1;
      if (end_send) open_read <= open_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OPEN_DEPTH; e++) begin
      if (kill.valid && kill_hits(kill.tag, kill.whole_job, open_bin[e].tag)) begin
        open_bin[e].killed <= 1'b1;
      end
      if (frame_done && done_final && !done_killed && (open_bin[e].tag == done_tag)) begin
        open_bin[e].done     <= 1'b1;
        open_bin[e].overflow <= !done_safe && (slot_overflow[done_parity] || done_overflow);
      end
    end
    if (open_push) begin
      open_bin[open_write[OPEN_PTR_W-1:0]] <= '{
          tag: open_push_tag,
          done: 1'b0,
          killed: kill.valid && kill_hits(kill.tag, kill.whole_job, open_push_tag),
          overflow: 1'b0
      };
    end
  end

  // ===========================================================================
  // Bin end
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else if (end_send) begin
      end_valid <= 1'b1;
    end else if (end_ready) begin
      end_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_send) begin
      end_tag      <= open_head.tag;
      end_overflow <= open_head.overflow && !open_head.killed;
      end_killed   <= open_head.killed;
    end
  end

endmodule
