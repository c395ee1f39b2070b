// =============================================================================
// sbk_xmul_checker.sv : assertions on the sequencer and multiplier
// =============================================================================

module sbk_xmul_checker
  import sbk_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // slot commands and block commands
  input logic           slot_valid,
  input logic           slot_ready,
  input sbk_tag_t       slot_tag,
  input sbk_slot_cmd_t  slot_cmd,
  input logic           block_valid,
  input logic           block_ready,
  input sbk_block_cmd_t block_cmd,

  // wipe frames
  input logic wipe_valid,
  input logic wipe_ready,
  input logic wipe_first,
  input logic wipe_killed,

  // FFT input and output
  input logic                       fft_in_valid,
  input logic                       fft_in_ready,
  input sbk_cplx_t      [LANES-1:0] fft_in_data,
  input sbk_frame_hdr_t             fft_in_hdr,
  input logic                       fft_in_first,
  input logic                       fft_in_last,
  input logic                       fft_out_ready,

  // planes
  input logic                                      hdr_valid,
  input logic                                      hdr_ready,
  input sbk_bin_hdr_t                              hdr,
  input logic                                      wr_ready,
  input logic         [      1:0]                  wr_valid,
  input logic         [      1:0][PLANE_IDX_W-1:0] wr_plane,
  input logic         [      1:0][    PHASE_W-1:0] wr_index,
  input sbk_cplx_t    [      1:0]                  wr_data,
  input logic         [      1:0]                  wr_final,
  input logic                                      end_valid,
  input logic                                      end_ready,
  input sbk_tag_t                                  end_tag,
  input logic                                      end_overflow,
  input logic                                      end_killed,
  input logic         [PHASE_W:0]                  read_count,
  input logic                                      read_all,

  // code store and kill
  input logic     code_ready,
  input logic     kill_valid,
  input sbk_tag_t kill_tag,
  input logic     kill_whole_job,

  // internal state of the output side
  input sbk_tag_t       write_tag,
  input logic           write_frame_final,
  input logic           write_frame_header,
  input logic           write_frame_full,
  input logic           write_frame_done,
  input logic           write_previous_open,
  input logic           queue_push,
  input logic           queue_full,
  input logic     [4:0] feed_occupancy,
  input logic           feed_running,
  input logic           feed_frame_killed,
  input logic           feed_discard,

  // replica reads of the code-chip store
  input logic                                 feed_start,
  input sbk_tag_t                             feed_tag,
  input sbk_frame_kind_e                      feed_kind,
  input logic                                 chip_read,
  input logic [sbk_xmul_pkg::CHIP_ADDR_W-1:0] chip_row_even,
  input logic [sbk_xmul_pkg::CHIP_ADDR_W-1:0] chip_row_odd
);

  localparam int BEATS = N / LANES;
  localparam int BEAT_W = LOG2_N - 2;
  localparam int FEED_DEPTH = 16;
  localparam int BLOCK_DEPTH = 8;

  function automatic logic kill_hits(input sbk_tag_t tag);
    kill_hits = (kill_tag.ctx == tag.ctx) && (kill_tag.job == tag.job)
             && (kill_whole_job || kill_tag.noise || (!tag.noise && (tag.bin >= kill_tag.bin)));
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  assert_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !slot_ready && !wipe_ready && !fft_out_ready && !code_ready)
  else $error("sbk_xmul: a port is ready during reset");

  // ===========================================================================
  // Payload held under backpressure
  // ===========================================================================

  assert_block_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_valid && !block_ready |=> block_valid && $stable(
      block_cmd
  ))
  else $error("sbk_xmul: block command changed while waiting");

  assert_fft_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_in_valid && !fft_in_ready |=> fft_in_valid
      && $stable(
      {fft_in_data, fft_in_hdr, fft_in_first, fft_in_last}
  ))
  else $error("sbk_xmul: FFT input beat changed while waiting");

  // A waiting header of killed work is withdrawn.
  assert_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && !hdr_ready && !(kill_valid && kill_hits(hdr.tag)) |=> hdr_valid && $stable(
      hdr
  ))
  else $error("sbk_xmul: bin header changed while waiting");

  assert_hdr_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && !hdr_ready && kill_valid && kill_hits(hdr.tag) |=> !hdr_valid)
  else $error("sbk_xmul: header of killed work still offered");

  assert_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid && !end_ready |=> end_valid && $stable(
      {end_tag, end_overflow, end_killed}
  ))
  else $error("sbk_xmul: bin end changed while waiting");

  for (genvar p = 0; p < 2; p++) begin : g_write_port
    assert_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[p] && !wr_ready |=> wr_valid[p]
        && $stable(
        {wr_plane[p], wr_index[p], wr_data[p], wr_final[p]}
    ))
    else $error("sbk_xmul: plane write changed while waiting");
  end

  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        block_valid,
        fft_in_valid,
        hdr_valid,
        wr_valid,
        end_valid,
        slot_ready,
        wipe_ready,
        fft_out_ready,
        code_ready
      }
  ))
  else $error("sbk_xmul: unknown handshake signal");

  // ===========================================================================
  // FFT input frames
  // ===========================================================================

  logic [                BEAT_W-1:0] in_beat;
  logic [$bits(sbk_frame_hdr_t)-2:0] in_fields;
  logic                              in_fire;

  assign in_fire = fft_in_valid && fft_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= '0;
    end else if (in_fire) begin
      in_beat <= in_beat + 1'b1;
      if (in_beat == '0) in_fields <= fft_in_hdr[$bits(sbk_frame_hdr_t)-1:1];
    end
  end

  assert_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire |-> (fft_in_first == (in_beat == '0)) && (fft_in_last == (in_beat == BEAT_W'(BEATS - 1))))
  else $error("sbk_xmul: FFT input frame is not %0d beats", BEATS);

  // Every field but the killed flag stays for the whole frame.
  assert_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire && (in_beat != '0) |->
      (fft_in_hdr[$bits(
      sbk_frame_hdr_t
  )-1:1] == in_fields))
  else $error("sbk_xmul: frame header changed inside a frame");

  assert_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire && fft_in_first |->
      (fft_in_hdr.inverse == fft_in_hdr.kind[2])
      && ((fft_in_hdr.kind == FRAME_SIGNAL) || fft_in_hdr.kind[2] || (fft_in_hdr.sched == SCHED_SAFE))
      && ((fft_in_hdr.kind != FRAME_SIGNAL)
          || (fft_in_hdr.sched == SCHED_SAFE) || (fft_in_hdr.sched == SCHED_FWD_NOMINAL))
      && (!fft_in_hdr.kind[2]
          || (fft_in_hdr.sched == SCHED_SAFE) || (fft_in_hdr.sched == SCHED_INV_NOMINAL)))
  else $error("sbk_xmul: frame kind and schedule disagree");

  assert_killed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire && fft_in_hdr.killed |-> (fft_in_data == '0))
  else $error("sbk_xmul: killed beat carries data");

  assert_killed_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_fire && fft_in_hdr.killed && !fft_in_last |=> !in_fire || fft_in_hdr.killed)
  else $error("sbk_xmul: killed flag fell inside a frame");

  // ===========================================================================
  // Wipe frames at the feed
  // ===========================================================================

  // A killed feed frame takes no wipe data, so an unmarked frame at the port
  // belongs to a later feed frame and must wait for it.
  assert_wipe_waits_for_live_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    wipe_valid && wipe_ready && wipe_first && !feed_discard && feed_running && feed_frame_killed
      |-> wipe_killed)
  else $error("sbk_xmul: unmarked wipe frame dropped while the running feed frame is killed");

  // ===========================================================================
  // Code-chip reads within the named set
  // ===========================================================================

  localparam int SET_ROWS = sbk_xmul_pkg::CHIP_ROWS;

  typedef struct packed {
    logic [CODE_SET_W-1:0] data_set;
    logic [CODE_SET_W-1:0] pilot_set;
    logic [CODE_SET_W-1:0] noise_set;
  } slot_sets_t;

  slot_sets_t                  slot_sets  [sbk_tag_t];
  logic                        read_known;
  logic       [CODE_SET_W-1:0] read_set;

  // The set comes from the slot command and is latched when the frame starts.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_sets.delete();
      read_known <= 1'b0;
    end else begin
      if (slot_valid && slot_ready) begin
        slot_sets[slot_tag] = '{data_set: slot_cmd.data_set, pilot_set: slot_cmd.pilot_set,
                                noise_set: slot_cmd.noise_set};
      end
      if (feed_start) begin
        read_known <= slot_sets.exists(feed_tag);
        if (slot_sets.exists(feed_tag)) begin
          case (feed_kind)
            FRAME_NOISE_CODE: read_set <= slot_sets[feed_tag].noise_set;
            FRAME_REPLICA_P:  read_set <= slot_sets[feed_tag].pilot_set;
            default:          read_set <= slot_sets[feed_tag].data_set;
          endcase
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic logic in_set(input logic [sbk_xmul_pkg::CHIP_ADDR_W-1:0] row,
                                  input logic [CODE_SET_W-1:0] set);
    in_set = (int'(row) >= int'(set) * SET_ROWS) && (int'(row) < (int'(set) + 1) * SET_ROWS);
  endfunction

  assert_chip_read_in_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    chip_read |-> read_known && in_set(chip_row_even, read_set) && in_set(chip_row_odd, read_set))
  else $error("sbk_xmul: code-store read of rows %0d and %0d outside set %0d", chip_row_even,
              chip_row_odd, read_set);

  // ===========================================================================
  // Block commands match forward frames
  // ===========================================================================

  typedef struct packed {
    sbk_tag_t       tag;
    logic [K_W-1:0] block;
    logic           killed;
    logic           started;
  } block_entry_t;

  block_entry_t block_queue[$];
  sbk_tag_t     kill_tags  [$];
  logic         kill_whole [$];

  // A command held on the port across a kill is still taken by the wipe,
  // which produces its frame for nothing. Such a command is skipped here.
  function automatic logic killed_before(input sbk_tag_t tag);
    killed_before = 1'b0;
    foreach (kill_tags[k]) begin
      if ((kill_tags[k].ctx == tag.ctx) && (kill_tags[k].job == tag.job)
          && (kill_whole[k] || kill_tags[k].noise || (!tag.noise && (tag.bin >= kill_tags[k].bin)))) begin
        killed_before = 1'b1;
      end
    end
  endfunction

  // The queues are simulation state and are updated in place.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      block_queue.delete();
    end else begin
      if (kill_valid) begin
        foreach (block_queue[e]) begin
          if (kill_hits(block_queue[e].tag) && !block_queue[e].started) block_queue[e].killed = 1'b1;
        end
        kill_tags.push_back(kill_tag);
        kill_whole.push_back(kill_whole_job);
        if (kill_tags.size() > 4) begin
          void'(kill_tags.pop_front());
          void'(kill_whole.pop_front());
        end
      end
      if (in_fire && fft_in_first && (fft_in_hdr.kind == FRAME_SIGNAL)) begin
        while ((block_queue.size() != 0) && !block_queue[0].started && (block_queue[0].killed
            || (killed_before(block_queue[0].tag) && ((block_queue[0].tag != fft_in_hdr.tag)
            || (block_queue[0].block != fft_in_hdr.block))))) begin
          void'(block_queue.pop_front());
        end
      end
      if (in_fire && fft_in_first && (fft_in_hdr.kind == FRAME_SIGNAL) && fft_in_hdr.killed) begin
        if ((block_queue.size() != 0) && block_queue[0].started
            && (block_queue[0].tag == fft_in_hdr.tag) && (block_queue[0].block == fft_in_hdr.block)) begin
          void'(block_queue.pop_front());
        end
      end
      if (in_fire && fft_in_first && (fft_in_hdr.kind == FRAME_SIGNAL) && !fft_in_hdr.killed) begin
        if (block_queue.size() == 0) begin
          $error("sbk_xmul: forward frame without a block command");
        end else begin
          if ((block_queue[0].tag != fft_in_hdr.tag) || (block_queue[0].block != fft_in_hdr.block)) begin
            $error("sbk_xmul: forward frame out of block command order");
          end
          void'(block_queue.pop_front());
        end
      end
      if (block_valid && block_ready) begin
        block_queue.push_back('{tag: block_cmd.tag, block: block_cmd.block, killed: 1'b0, started: 1'b0});
        if (block_queue.size() > BLOCK_DEPTH) $error("sbk_xmul: too many block commands ahead");
      end

      // A forward frame that starts live belongs to the oldest live command
      // not yet started. A later kill cuts it short at the feed, so the kill
      // no longer withdraws its command.
      if (feed_start && (feed_kind == FRAME_SIGNAL) && !(kill_valid && kill_hits(feed_tag))) begin
        foreach (block_queue[e]) begin
          if (!block_queue[e].started && !block_queue[e].killed && (block_queue[e].tag == feed_tag)) begin
            block_queue[e].started = 1'b1;
            break;
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Interlock
  // ===========================================================================

  // Bins open in the combiner, oldest first, as its ports show them.
  typedef struct packed {
    sbk_tag_t         tag;
    logic [PHASE_W:0] length;
  } open_entry_t;

  open_entry_t             open_bins    [$];
  logic        [PHASE_W:0] oldest_max;
  logic        [PHASE_W:0] write_number;
  sbk_tag_t                headers      [$];
  sbk_tag_t                ended        [$];

  // The write checks read the queues in the same block as their updates.
  // Split across blocks, the order of the two at a clock edge is up to the
  // simulator, and a check could see a bin that read_count already shows as
  // closed.
  always @(posedge clk) begin
    if (!rst_n) begin
      open_bins.delete();
      ended.delete();
      oldest_max   <= '0;
      write_number <= '0;
      headers.delete();
    end else begin
      // closes shown on the ports in this cycle
      if (read_all) begin
        open_bins.delete();
      end else if ((open_bins.size() != 0)
                   && ((read_count < oldest_max) || (read_count >= open_bins[0].length))) begin
        void'(open_bins.pop_front());
        oldest_max <= read_count;
      end else if (read_count > oldest_max) begin
        oldest_max <= read_count;
      end

      // window order against the bins open in this cycle
      if ((wr_valid != '0) && (open_bins.size() != 0) && (open_bins[0].tag != write_tag)) begin
        logic [PHASE_W:0] last;
        last = write_number + (PHASE_W + 1)'(wr_valid[1] && wr_valid[0]);
        if ((open_bins[0].tag.ctx != write_tag.ctx) || (open_bins[0].tag.job != write_tag.job)
            || open_bins[0].tag.noise || write_tag.noise) begin
          $error("sbk_xmul: plane write while another job's bin is open in the combiner");
        end else if (read_count <= last) begin
          $error("sbk_xmul: write number %0d before the previous bin read it (read_count %0d)",
                 last, read_count);
        end
      end

      // A header taken in the cycle of its own kill opens no bin.
      if (hdr_valid && hdr_ready) begin
        if (!(kill_valid && kill_hits(hdr.tag))) begin
          if (open_bins.size() == 0) oldest_max <= '0;
          open_bins.push_back(
              '{tag: hdr.tag,
              length: hdr.tag.noise ? (PHASE_W + 1)'(NP) : (PHASE_W + 1)'(1) << hdr.log2_w});
          if (open_bins.size() > 2) $error("sbk_xmul: more than two bin headers open");
        end
        headers.push_front(hdr.tag);
        if (headers.size() > 4) void'(headers.pop_back());
      end

      if (wr_ready)
        write_number <= write_number + (PHASE_W + 1)'(wr_valid[0]) + (PHASE_W + 1)'(wr_valid[1]);
      if (write_frame_done) write_number <= '0;

      if (end_valid && end_ready) begin
        ended.push_front(end_tag);
        if (ended.size() > 4) void'(ended.pop_back());
      end

      // A discarded slot runs again under the same tag.
      if (slot_valid && slot_ready) begin
        for (int e = ended.size() - 1; e >= 0; e--) if (ended[e] == slot_tag) ended.delete(e);
      end

      // header before the final plane, no write after the bin end
      if (((wr_valid & wr_final) != '0) || (write_frame_full && (wr_valid != '0))) begin
        logic found;
        found = 1'b0;
        foreach (headers[h]) if (headers[h] == write_tag) found = 1'b1;
        if (!found) $error("sbk_xmul: plane written before its bin header");
      end
      if (wr_valid != '0) begin
        foreach (ended[e]) begin
          if (ended[e] == write_tag) $error("sbk_xmul: plane write after the bin end");
        end
      end
    end
  end

  // A full-code-space bin keeps every lag, so each beat writes both ports.
  assert_full_every_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_frame_full && (wr_valid != '0) |->
      (wr_valid == 2'b11) && (wr_index[1] == wr_index[0] + PHASE_W'(NP / 2)))
  else $error("sbk_xmul: full-code-space beat without both lags");

  // The first header of a job and every full-code-space header are offered
  // only once the combiner has read every bin, and read_all stays high until
  // the header is taken because nothing else can open a bin.
  sbk_tag_t last_taken;
  logic     taken_any;
  logic     hdr_new_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_any <= 1'b0;
    end else if (hdr_valid && hdr_ready) begin
      taken_any  <= 1'b1;
      last_taken <= hdr.tag;
    end
  end

  assign hdr_new_job = !taken_any || hdr.tag.noise || last_taken.noise
                    || (hdr.tag.ctx != last_taken.ctx) || (hdr.tag.job != last_taken.job);

  assert_header_after_read_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && (hdr_new_job || (hdr.mode == MODE_FULL)) |-> read_all)
  else $error("sbk_xmul: %s header offered while the combiner has a bin open",
              hdr_new_job ? "first" : "full-code-space");

  // The window interlock has no full-code-space term, so a full-code-space
  // write relies on its header wait to find no other bin open.
  assert_full_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_frame_full && (wr_valid != '0) |-> !write_previous_open)
  else $error("sbk_xmul: full-code-space write while another bin is open in the combiner");

  assert_full_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_frame_full && (wr_valid != '0) && !write_frame_header |-> !hdr_valid || (hdr.tag != write_tag))
  else $error("sbk_xmul: full-code-space write while its own header waits");

  // ===========================================================================
  // Channels and replicas of each mode
  // ===========================================================================

  typedef struct packed {
    sbk_mode_e      mode;
    logic           channel;
    logic           both;
    logic [K_W-1:0] blocks;
  } slot_mode_t;

  slot_mode_t slot_modes [sbk_tag_t];
  logic       next_pilot [sbk_tag_t];

  function automatic logic mode_pilot(slot_mode_t m);
    case (m.mode)
      MODE_PILOT: return 1'b1;
      MODE_DATA:  return 1'b0;
      default:    return m.channel;
    endcase
  endfunction

  function automatic logic two_channels(slot_mode_t m);
    return (m.mode == MODE_DUAL) || ((m.mode == MODE_FULL) && m.both);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_modes.delete();
      next_pilot.delete();
    end else begin
      if (slot_valid && slot_ready && !slot_tag.noise) begin
        slot_modes[slot_tag] = '{mode: slot_cmd.mode, channel: slot_cmd.channel,
                                 both: slot_cmd.both,
                                 blocks: (slot_cmd.mode == MODE_FULL) ? slot_cmd.blocks : slot_cmd.k};
        next_pilot[slot_tag] = 1'b0;
      end
      if (in_fire && fft_in_first && !fft_in_hdr.killed && fft_in_hdr.kind[2]
          && !fft_in_hdr.tag.noise && slot_modes.exists(fft_in_hdr.tag)) begin
        slot_mode_t m;
        logic       pilot;
        m     = slot_modes[fft_in_hdr.tag];
        pilot = fft_in_hdr.kind == FRAME_INV_P;
        if (fft_in_hdr.block >= m.blocks) $error("sbk_xmul: inverse frame of block %0d past the bin", fft_in_hdr.block);
        if (two_channels(m)) begin
          if (pilot != next_pilot[fft_in_hdr.tag]) $error("sbk_xmul: data and pilot inverse frames out of turn");
          next_pilot[fft_in_hdr.tag] = !pilot;
        end else if (pilot != mode_pilot(m)) begin
          $error("sbk_xmul: inverse frame on the wrong channel for mode %0d", m.mode);
        end
      end
      if (in_fire && fft_in_first && !fft_in_hdr.killed
          && ((fft_in_hdr.kind == FRAME_REPLICA_D) || (fft_in_hdr.kind == FRAME_REPLICA_P))
          && slot_modes.exists(fft_in_hdr.tag)) begin
        slot_mode_t m;
        m = slot_modes[fft_in_hdr.tag];
        if (!two_channels(m) && ((fft_in_hdr.kind == FRAME_REPLICA_P) != mode_pilot(m))) begin
          $error("sbk_xmul: replica of a channel that mode %0d does not use", m.mode);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assert_final_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_valid != '0) |-> ((wr_final & wr_valid) == ({2{write_frame_final}} & wr_valid)))
  else $error("sbk_xmul: wr_final disagrees with the frame");

  // ===========================================================================
  // Queues
  // ===========================================================================

  assert_frame_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("sbk_xmul: frame queue overflow");

  assert_feed_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) feed_occupancy <= 5'(FEED_DEPTH))
  else $error("sbk_xmul: feed FIFO overflow");

endmodule

// =============================================================================
// Binding
// =============================================================================

bind sbk_xmul sbk_xmul_checker u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .slot_valid         (slots.valid),
  .slot_ready         (slots.ready),
  .slot_tag           (slots.cmd.tag),
  .slot_cmd           (slots.cmd),
  .block_valid        (blocks.valid),
  .block_ready        (blocks.ready),
  .block_cmd          (blocks.cmd),
  .wipe_valid         (wipe_frames.valid),
  .wipe_ready         (wipe_frames.ready),
  .wipe_first         (wipe_frames.first),
  .wipe_killed        (wipe_frames.hdr.killed),
  .fft_in_valid       (fft_in.valid),
  .fft_in_ready       (fft_in.ready),
  .fft_in_data        (fft_in.data),
  .fft_in_hdr         (fft_in.hdr),
  .fft_in_first       (fft_in.first),
  .fft_in_last        (fft_in.last),
  .fft_out_ready      (fft_out.ready),
  .hdr_valid          (planes.hdr_valid),
  .hdr_ready          (planes.hdr_ready),
  .hdr                (planes.hdr),
  .wr_ready           (planes.wr_ready),
  .wr_valid           (planes.wr_valid),
  .wr_plane           (planes.wr_plane),
  .wr_index           (planes.wr_index),
  .wr_data            (planes.wr_data),
  .wr_final           (planes.wr_final),
  .end_valid          (planes.end_valid),
  .end_ready          (planes.end_ready),
  .end_tag            (planes.end_tag),
  .end_overflow       (planes.end_overflow),
  .end_killed         (planes.end_killed),
  .read_count         (planes.read_count),
  .read_all           (planes.read_all),
  .code_ready         (code.ready),
  .kill_valid         (kill.valid),
  .kill_tag           (kill.tag),
  .kill_whole_job     (kill.whole_job),
  .write_tag          (u_window.frame.tag),
  .write_frame_final  (u_window.frame.final_frame),
  .write_frame_header (u_window.frame.header_frame),
  .write_frame_full   (u_window.frame.full),
  .write_frame_done   (u_window.frame_pop),
  .write_previous_open(u_window.previous_open),
  .queue_push         (queue_push),
  .queue_full         (queue_full),
  .feed_occupancy     (u_feed.occupancy),
  .feed_running       (u_feed.running),
  .feed_frame_killed  (u_feed.frame_killed),
  .feed_discard       (u_feed.wipe_discard),
  .feed_start         (feed_start),
  .feed_tag           (feed_frame.hdr.tag),
  .feed_kind          (feed_frame.hdr.kind),
  .chip_read          (chip_read),
  .chip_row_even      (chip_row_even),
  .chip_row_odd       (chip_row_odd)
);
