// =============================================================================
// sbk_top_checker.sv : handshake and protocol assertions at the top level
// =============================================================================

module sbk_top_checker
  import sbk_pkg::*;
#(
  parameter bit OFFLOAD = 1'b1
) (
  input logic                 core_clk,
  input logic                 core_rst_n,

  // APB and interrupts
  input logic                 psel,
  input logic                 penable,
  input logic                 pwrite,
  input logic [15:0]          paddr,
  input logic [31:0]          pwdata,
  input logic                 pready,
  input logic [31:0]          prdata,
  input logic                 pslverr,
  input logic [3:0]           irq,

  // AXI master, offload build
  input logic                 arvalid,
  input logic                 arready,
  input logic [3:0]           arid,
  input logic [39:0]          araddr,
  input logic [7:0]           arlen,
  input logic [2:0]           arsize,
  input logic [1:0]           arburst,
  input logic                 rvalid,
  input logic                 rready,
  input logic                 rlast,
  input logic                 awvalid,
  input logic                 awready,
  input logic [3:0]           awid,
  input logic [39:0]          awaddr,
  input logic [7:0]           awlen,
  input logic [2:0]           awsize,
  input logic [1:0]           awburst,
  input logic                 wvalid,
  input logic                 wready,
  input logic [127:0]         wdata,
  input logic [15:0]          wstrb,
  input logic                 wlast,
  input logic                 bvalid,
  input logic                 bready,

  // snap_bus
  input logic                 snap_req_valid,
  input logic                 snap_req_ready,
  input sbk_read_req_t        snap_req,
  input logic                 snap_beat_valid,
  input logic                 snap_beat_ready,
  input sbk_tag_t             snap_beat_tag,
  input logic [63:0]          snap_beat_samples,
  input logic [3:0]           snap_beat_count,
  input logic                 snap_beat_last,
  input logic                 snap_beat_error,

  // block_bus and slot_bus
  input logic                 block_valid,
  input logic                 block_ready,
  input sbk_block_cmd_t       block_cmd,
  input logic                 slot_valid,
  input logic                 slot_ready,
  input sbk_slot_cmd_t        slot_cmd,

  // wipe_bus, fft_in_bus and fft_out_bus
  input logic                 wipe_valid,
  input logic                 wipe_ready,
  input sbk_frame_hdr_t       wipe_hdr,
  input sbk_cplx_t [3:0]      wipe_data,
  input logic                 wipe_last,
  input logic                 fft_in_valid,
  input logic                 fft_in_ready,
  input sbk_frame_hdr_t       fft_in_hdr,
  input sbk_cplx_t [3:0]      fft_in_data,
  input logic                 fft_in_last,
  input logic                 fft_out_valid,
  input logic                 fft_out_ready,
  input sbk_frame_hdr_t       fft_out_hdr,
  input sbk_cplx_t [3:0]      fft_out_data,
  input logic                 fft_out_last,

  // plane_bus
  input logic                 plane_hdr_valid,
  input logic                 plane_hdr_ready,
  input sbk_bin_hdr_t         plane_hdr,
  input logic                 plane_wr_ready,
  input logic [1:0]           plane_wr_valid,
  input logic [1:0][4:0]      plane_wr_plane,
  input logic [1:0][PHASE_W-1:0] plane_wr_index,
  input sbk_cplx_t [1:0]      plane_wr_data,
  input logic                 plane_end_valid,
  input logic                 plane_end_ready,
  input sbk_tag_t             plane_end_tag,

  // result_bus and record_bus
  input logic                 result_valid,
  input logic                 result_ready,
  input sbk_result_t          result,
  input logic                 record_valid,
  input logic                 record_ready,
  input sbk_record_t          record,

  // job_bus
  input logic                 job_start_valid,
  input logic                 job_start_ready,
  input sbk_tag_t             job_start_tag,
  input logic                 job_bin_valid,
  input logic                 job_end_valid,
  input logic                 job_end_ready,
  input sbk_tag_t             job_end_tag,
  input logic                 job_done_valid,

  // code_bus, submit_bus, capture_bus, kill_bus and error_bus
  input logic                 code_valid,
  input logic                 code_ready,
  input logic [44:0]          code_payload,
  input logic                 submit_valid,
  input logic                 submit_done,
  input logic [513:0]         submit_payload,
  input logic                 capture_valid,
  input logic                 capture_done,
  input logic [4:0]           capture_payload,
  input logic                 kill_valid,
  input logic                 error_valid
);

  // ===========================================================================
  // Properties
  // ===========================================================================

  default clocking cb @(posedge core_clk);
  endclocking

  // Two cycles out of reset, so registered outputs have left their reset path
  logic settled;
  logic settled_q;
  always_ff @(posedge core_clk) begin
    settled   <= core_rst_n;
    settled_q <= settled && core_rst_n;
  end

  property p_hold(valid, ready, payload);
    disable iff (core_rst_n !== 1'b1)
    valid && !ready |=> valid && $stable(payload);
  endproperty

  property p_known(signal);
    disable iff (core_rst_n !== 1'b1)
    settled_q |-> !$isunknown(signal);
  endproperty

  property p_when(condition, consequence);
    disable iff (core_rst_n !== 1'b1)
    condition |-> consequence;
  endproperty

  // Third cycle of a reset, so no state from before it counts
  property p_in_reset(consequence);
    !core_rst_n ##1 !core_rst_n ##1 !core_rst_n |-> consequence;
  endproperty

  property p_next(condition, consequence);
    disable iff (core_rst_n !== 1'b1)
    condition |=> consequence;
  endproperty

  // ===========================================================================
  // APB slave
  // ===========================================================================

  a_apb_known:        assert property (p_known({pready, irq}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_known failed");
  a_apb_resp_known:   assert property (p_when(psel && penable && pready, !$isunknown({pslverr, prdata})))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_resp_known failed");
  a_apb_setup:        assert property (p_next(psel && !penable, psel && penable))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_setup failed");
  a_apb_hold:         assert property (p_hold(psel && penable, pready, {paddr, pwrite, pwdata}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_hold failed");
  a_apb_ready_end:    assert property (p_next(psel && penable && pready, !penable))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_ready_end failed");

  // PREADY stays low while the core is in reset
  a_apb_reset:        assert property (p_in_reset(!pready))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_apb_reset failed");

  // ===========================================================================
  // AXI master
  // ===========================================================================

  int outstanding;
  int drain_cycles;

  if (OFFLOAD) begin : g_axi
    a_ar_known:       assert property (p_known({arvalid, rready, awvalid, wvalid, bready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_ar_known failed");
    a_ar_hold:        assert property (p_hold(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_ar_hold failed");
    a_ar_shape:       assert property (p_when(arvalid, arid == 4'd0 && arlen == 8'd15 && arsize == 3'd4
                                                          && arburst == 2'd1 && araddr[7:0] == 8'h00))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_ar_shape failed");
    a_r_ready:        assert property (p_when(settled_q, rready))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_r_ready failed");
    a_aw_hold:        assert property (p_hold(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_aw_hold failed");
    a_aw_shape:       assert property (p_when(awvalid, awid == 4'd0 && awlen == 8'd7 && awsize == 3'd4
                                                          && awburst == 2'd1 && awaddr[6:0] == 7'h00))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_aw_shape failed");
    a_w_hold:         assert property (p_hold(wvalid, wready, {wdata, wstrb, wlast}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_w_hold failed");
    a_outstanding:    assert property (p_when(1'b1, outstanding <= 16))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_outstanding failed");
    a_axi_reset:      assert property (p_in_reset(!arvalid && !rready && !awvalid && !wvalid && !bready))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_axi_reset failed");

    // Bursts from before a reset may still return, so the count stops at 0
    always_ff @(posedge core_clk) begin
      if (!core_rst_n) outstanding <= 0;
      else if (outstanding + int'(arvalid && arready) - int'(rvalid && rready && rlast) < 0) outstanding <= 0;
      else outstanding <= outstanding + int'(arvalid && arready) - int'(rvalid && rready && rlast);
    end

    // No read is issued while bursts from before the reset may drain
    always_ff @(posedge core_clk) begin
      if (!core_rst_n) drain_cycles <= 0;
      else if (drain_cycles < 4096) drain_cycles <= drain_cycles + 1;
    end

    a_drain_no_read:  assert property (p_when(drain_cycles < 4096, !arvalid))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_drain_no_read failed");
  end

  // ===========================================================================
  // Internal streams
  // ===========================================================================

  a_snap_req_hold:    assert property (p_hold(snap_req_valid, snap_req_ready, snap_req))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_snap_req_hold failed");
  a_snap_beat_hold:   assert property (p_hold(snap_beat_valid, snap_beat_ready,
                                              {snap_beat_tag, snap_beat_samples, snap_beat_count,
                                               snap_beat_last, snap_beat_error}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_snap_beat_hold failed");
  a_block_hold:       assert property (p_hold(block_valid, block_ready, block_cmd))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_block_hold failed");
  a_slot_hold:        assert property (p_hold(slot_valid, slot_ready, slot_cmd))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_slot_hold failed");
  a_wipe_hold:        assert property (p_hold(wipe_valid, wipe_ready, {wipe_hdr, wipe_data, wipe_last}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_wipe_hold failed");
  a_fft_in_hold:      assert property (p_hold(fft_in_valid, fft_in_ready, {fft_in_hdr, fft_in_data, fft_in_last}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_fft_in_hold failed");
  a_fft_out_hold:     assert property (p_hold(fft_out_valid, fft_out_ready,
                                              {fft_out_hdr, fft_out_data, fft_out_last}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_fft_out_hold failed");
  a_plane_hdr_hold:   assert property (p_hold(plane_hdr_valid, plane_hdr_ready, plane_hdr))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_hdr_hold failed");
  a_plane_wr0_hold:   assert property (p_hold(plane_wr_valid[0], plane_wr_ready,
                                              {plane_wr_plane[0], plane_wr_index[0], plane_wr_data[0]}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_wr0_hold failed");
  a_plane_wr1_hold:   assert property (p_hold(plane_wr_valid[1], plane_wr_ready,
                                              {plane_wr_plane[1], plane_wr_index[1], plane_wr_data[1]}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_wr1_hold failed");
  a_plane_end_hold:   assert property (p_hold(plane_end_valid, plane_end_ready, plane_end_tag))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_end_hold failed");
  a_result_hold:      assert property (p_hold(result_valid, result_ready, result))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_result_hold failed");
  a_record_hold:      assert property (p_hold(record_valid, record_ready, record))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_record_hold failed");
  a_job_start_hold:   assert property (p_hold(job_start_valid, job_start_ready, job_start_tag))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_job_start_hold failed");
  a_job_end_hold:     assert property (p_hold(job_end_valid, job_end_ready, job_end_tag))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_job_end_hold failed");
  a_code_hold:        assert property (p_hold(code_valid, code_ready, code_payload))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_code_hold failed");
  a_submit_hold:      assert property (p_hold(submit_valid, submit_done, submit_payload))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_submit_hold failed");
  a_capture_hold:     assert property (p_hold(capture_valid, capture_done, capture_payload))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_capture_hold failed");

  // Plane writes stay inside the combiner buffer
  a_plane_wr0_range:  assert property (p_when(plane_wr_valid[0], plane_wr_plane[0] < PLANES))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_wr0_range failed");
  a_plane_wr1_range:  assert property (p_when(plane_wr_valid[1], plane_wr_plane[1] < PLANES))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_wr1_range failed");

  // ===========================================================================
  // Known control after reset
  // ===========================================================================

  a_snap_known:       assert property (p_known({snap_req_valid, snap_req_ready, snap_beat_valid, snap_beat_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_snap_known failed");
  a_block_known:      assert property (p_known({block_valid, block_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_block_known failed");
  a_slot_known:       assert property (p_known({slot_valid, slot_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_slot_known failed");
  a_wipe_ctl_known:   assert property (p_known({wipe_valid, wipe_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_wipe_ctl_known failed");
  a_fft_in_known:     assert property (p_known({fft_in_valid, fft_in_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_fft_in_known failed");
  a_fft_out_known:    assert property (p_known({fft_out_valid, fft_out_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_fft_out_known failed");
  a_plane_hdr_known:  assert property (p_known({plane_hdr_valid, plane_hdr_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_hdr_known failed");
  a_plane_wr_known:   assert property (p_known({plane_wr_valid, plane_wr_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_wr_known failed");
  a_plane_end_known:  assert property (p_known({plane_end_valid, plane_end_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_plane_end_known failed");
  a_result_ctl_known: assert property (p_known({result_valid, result_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_result_ctl_known failed");
  a_record_ctl_known: assert property (p_known({record_valid, record_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_record_ctl_known failed");
  a_job_known:        assert property (p_known({job_start_valid, job_start_ready, job_bin_valid,
                                                job_end_valid, job_end_ready, job_done_valid}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_job_known failed");
  a_code_known:       assert property (p_known({code_valid, code_ready}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_code_known failed");
  a_submit_known:     assert property (p_known({submit_valid, submit_done}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_submit_known failed");
  a_capture_known:    assert property (p_known({capture_valid, capture_done}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_capture_known failed");
  a_kill_known:       assert property (p_known({kill_valid, error_valid}))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_kill_known failed");
  a_wipe_known:       assert property (p_when(wipe_valid, !$isunknown(wipe_hdr)))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_wipe_known failed");
  a_record_known:     assert property (p_when(record_valid, !$isunknown(record)))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_record_known failed");
  a_result_known:     assert property (p_when(result_valid, !$isunknown(result.kind)))
                      else sbk_tb_pkg::sbk_hub::fail("sbk_top_checker: a_result_known failed");
endmodule
