// =============================================================================
// sbk_tb_monitors.sv : bound monitors feeding the testbench hub
// =============================================================================

// =============================================================================
// Job records
// =============================================================================

module sbk_tb_record_monitor
  import sbk_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        valid,
  input logic        ready,
  input sbk_record_t record
);
  bit waiting;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1 && !waiting)
      sbk_tb_pkg::sbk_hub::record_offered[record.ctx] = $realtime;
    if (rst_n === 1'b1 && valid === 1'b1 && ready === 1'b1) begin
      sbk_tb_pkg::sbk_hub::records.push_back(record);
      sbk_tb_pkg::sbk_hub::record_taken[record.ctx] = $realtime;
    end
    waiting <= (rst_n === 1'b1 && valid === 1'b1 && ready !== 1'b1);
  end
endmodule

// =============================================================================
// Phase results, kept for debugging a failing record
// =============================================================================

module sbk_tb_result_monitor
  import sbk_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        valid,
  input logic        ready,
  input sbk_result_t result
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1 && ready === 1'b1)
      sbk_tb_pkg::sbk_hub::results.push_back(result);
  end
endmodule

// =============================================================================
// Bin outcomes and core cycle count
// =============================================================================

module sbk_tb_job_monitor
  import sbk_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input logic     bin_valid,
  input sbk_tag_t bin_tag,
  input logic     bin_commit
);
  sbk_tb_pkg::sbk_bin_event_t entry;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && bin_valid === 1'b1) begin
      entry.cycle  = sbk_tb_pkg::sbk_hub::core_cycle;
      entry.tag    = bin_tag;
      entry.commit = bin_commit;
      sbk_tb_pkg::sbk_hub::bin_events.push_back(entry);
    end
  end
endmodule

// =============================================================================
// Snapshot read requests, offload build
// =============================================================================

module sbk_tb_snap_monitor
  import sbk_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          req_valid,
  input logic          req_ready,
  input sbk_read_req_t req
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && req_valid === 1'b1 && req_ready === 1'b1) begin
      sbk_tb_pkg::sbk_hub::requests.push_back(req);
      sbk_tb_pkg::sbk_hub::request_cycles.push_back(sbk_tb_pkg::sbk_hub::core_cycle);
    end
  end
endmodule

// =============================================================================
// Kill pulses, offload build
// =============================================================================

module sbk_tb_kill_monitor
  import sbk_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input logic     valid,
  input sbk_tag_t tag,
  input logic     whole_job
);
  sbk_tb_pkg::sbk_kill_t entry;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1) begin
      entry.cycle     = sbk_tb_pkg::sbk_hub::core_cycle;
      entry.tag       = tag;
      entry.whole_job = whole_job;
      sbk_tb_pkg::sbk_hub::kills.push_back(entry);
    end
  end
endmodule

// =============================================================================
// Front-end link state, receiver build
// =============================================================================

module sbk_tb_link_monitor (
  input logic clk,
  input logic rst_n,
  input logic linked
);
  always @(posedge clk) sbk_tb_pkg::sbk_hub::linked = (rst_n === 1'b1) && (linked === 1'b1);
endmodule

// =============================================================================
// Slot commands accepted by the sequencer
// =============================================================================

module sbk_tb_slot_monitor
  import sbk_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          valid,
  input logic          ready,
  input sbk_slot_cmd_t cmd
);
  sbk_tb_pkg::sbk_slot_event_t entry;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1 && ready === 1'b1) begin
      entry.cycle   = sbk_tb_pkg::sbk_hub::core_cycle;
      entry.tag     = cmd.tag;
      entry.safe    = cmd.safe;
      entry.new_job = cmd.new_job;
      sbk_tb_pkg::sbk_hub::slots.push_back(entry);
    end
  end
endmodule

// =============================================================================
// Bin headers taken by the combiner
// =============================================================================

module sbk_tb_plane_monitor
  import sbk_pkg::*;
(
  input logic         clk,
  input logic         rst_n,
  input logic         valid,
  input logic         ready,
  input sbk_bin_hdr_t hdr
);
  sbk_tb_pkg::sbk_plane_event_t entry;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1 && ready === 1'b1) begin
      entry.cycle = sbk_tb_pkg::sbk_hub::core_cycle;
      entry.tag   = hdr.tag;
      sbk_tb_pkg::sbk_hub::plane_headers.push_back(entry);
    end
  end
endmodule

// =============================================================================
// Frames and busy cycles at the FFT input
// =============================================================================

module sbk_tb_fft_monitor
  import sbk_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
  input logic           valid,
  input logic           ready,
  input logic           first,
  input sbk_frame_hdr_t hdr
);
  sbk_tb_pkg::sbk_frame_event_t entry;
  sbk_tb_pkg::sbk_cycle_run_t   run;
  longint unsigned              cycle;
  int                           last;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b1 && ready === 1'b1) begin
      cycle = sbk_tb_pkg::sbk_hub::core_cycle;
      if (first === 1'b1) begin
        entry.cycle   = cycle;
        entry.tag     = hdr.tag;
        entry.kind    = hdr.kind;
        entry.inverse = hdr.inverse;
        sbk_tb_pkg::sbk_hub::fft_frames.push_back(entry);
      end
      last = sbk_tb_pkg::sbk_hub::fft_busy.size() - 1;
      if (last >= 0 && sbk_tb_pkg::sbk_hub::fft_busy[last].last + 1 == cycle) begin
        sbk_tb_pkg::sbk_hub::fft_busy[last].last = cycle;
      end else begin
        run.first = cycle;
        run.last  = cycle;
        sbk_tb_pkg::sbk_hub::fft_busy.push_back(run);
      end
    end
  end
endmodule

// =============================================================================
// Cycles with the sequencer empty and no slot offered
// =============================================================================

module sbk_tb_sequencer_monitor (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic busy,
  input logic waiting
);
  sbk_tb_pkg::sbk_cycle_run_t run;
  longint unsigned            cycle;
  int                         last;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && valid === 1'b0 && busy === 1'b0 && waiting === 1'b0) begin
      cycle = sbk_tb_pkg::sbk_hub::core_cycle;
      last  = sbk_tb_pkg::sbk_hub::slot_empty.size() - 1;
      if (last >= 0 && sbk_tb_pkg::sbk_hub::slot_empty[last].last + 1 == cycle) begin
        sbk_tb_pkg::sbk_hub::slot_empty[last].last = cycle;
      end else begin
        run.first = cycle;
        run.last  = cycle;
        sbk_tb_pkg::sbk_hub::slot_empty.push_back(run);
      end
    end
  end
endmodule
