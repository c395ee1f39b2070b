// =============================================================================
// sbk_tb_binds.sv : monitor and checker binds into the top level
// =============================================================================

`ifdef SBK_TB_RX
  `define SBK_TB_TOP sbk_top_rx
`else
  `define SBK_TB_TOP sbk_top_ax
`endif

// =============================================================================
// Hub monitors
// =============================================================================

bind `SBK_TB_TOP sbk_tb_record_monitor u_tb_record_monitor (
  .clk    (core_clk),
  .rst_n  (core_rst_n),
  .valid  (record_bus.valid),
  .ready  (record_bus.ready),
  .record (record_bus.record)
);

bind `SBK_TB_TOP sbk_tb_result_monitor u_tb_result_monitor (
  .clk    (core_clk),
  .rst_n  (core_rst_n),
  .valid  (result_bus.valid),
  .ready  (result_bus.ready),
  .result (result_bus.result)
);

bind `SBK_TB_TOP sbk_tb_job_monitor u_tb_job_monitor (
  .clk        (core_clk),
  .rst_n      (core_rst_n),
  .bin_valid  (job_bus.bin_valid),
  .bin_tag    (job_bus.bin_tag),
  .bin_commit (job_bus.bin_commit)
);

bind `SBK_TB_TOP sbk_tb_slot_monitor u_tb_slot_monitor (
  .clk   (core_clk),
  .rst_n (core_rst_n),
  .valid (slot_bus.valid),
  .ready (slot_bus.ready),
  .cmd   (slot_bus.cmd)
);

bind `SBK_TB_TOP sbk_tb_plane_monitor u_tb_plane_monitor (
  .clk   (core_clk),
  .rst_n (core_rst_n),
  .valid (plane_bus.hdr_valid),
  .ready (plane_bus.hdr_ready),
  .hdr   (plane_bus.hdr)
);

bind `SBK_TB_TOP sbk_tb_fft_monitor u_tb_fft_monitor (
  .clk   (core_clk),
  .rst_n (core_rst_n),
  .valid (fft_in_bus.valid),
  .ready (fft_in_bus.ready),
  .first (fft_in_bus.first),
  .hdr   (fft_in_bus.hdr)
);

bind `SBK_TB_TOP sbk_tb_sequencer_monitor u_tb_sequencer_monitor (
  .clk     (core_clk),
  .rst_n   (core_rst_n),
  .valid   (slot_bus.valid),
  .busy    (slot_bus.busy),
  .waiting (slot_bus.waiting)
);

`ifdef SBK_TB_RX
bind sbk_top_rx sbk_tb_link_monitor u_tb_link_monitor (
  .clk    (core_clk),
  .rst_n  (core_rst_n),
  .linked (capture_bus.linked)
);
`else
bind sbk_top_ax sbk_tb_snap_monitor u_tb_snap_monitor (
  .clk       (core_clk),
  .rst_n     (core_rst_n),
  .req_valid (snap_bus.req_valid),
  .req_ready (snap_bus.req_ready),
  .req       (snap_bus.req)
);

bind sbk_top_ax sbk_tb_kill_monitor u_tb_kill_monitor (
  .clk       (core_clk),
  .rst_n     (core_rst_n),
  .valid     (kill_bus.valid),
  .tag       (kill_bus.tag),
  .whole_job (kill_bus.whole_job)
);
`endif

// =============================================================================
// Top-level checker
// =============================================================================

bind `SBK_TB_TOP sbk_top_checker #(
`ifdef SBK_TB_RX
  .OFFLOAD (1'b0)
`else
  .OFFLOAD (1'b1)
`endif
) u_top_checker (
  .core_clk          (core_clk),
  .core_rst_n        (core_rst_n),
  .psel              (psel),
  .penable           (penable),
  .pwrite            (pwrite),
  .paddr             (paddr),
  .pwdata            (pwdata),
  .pready            (pready),
  .prdata            (prdata),
  .pslverr           (pslverr),
  .irq               (irq),
`ifdef SBK_TB_RX
  .arvalid           (1'b0),
  .arready           (1'b0),
  .arid              (4'd0),
  .araddr            (40'd0),
  .arlen             (8'd15),
  .arsize            (3'd4),
  .arburst           (2'd1),
  .rvalid            (1'b0),
  .rready            (1'b1),
  .rlast             (1'b0),
  .awvalid           (1'b0),
  .awready           (1'b0),
  .awid              (4'd0),
  .awaddr            (40'd0),
  .awlen             (8'd7),
  .awsize            (3'd4),
  .awburst           (2'd1),
  .wvalid            (1'b0),
  .wready            (1'b0),
  .wdata             (128'd0),
  .wstrb             (16'hFFFF),
  .wlast             (1'b0),
  .bvalid            (1'b0),
  .bready            (1'b0),
`else
  .arvalid           (m_axi_arvalid),
  .arready           (m_axi_arready),
  .arid              (m_axi_arid),
  .araddr            (m_axi_araddr),
  .arlen             (m_axi_arlen),
  .arsize            (m_axi_arsize),
  .arburst           (m_axi_arburst),
  .rvalid            (m_axi_rvalid),
  .rready            (m_axi_rready),
  .rlast             (m_axi_rlast),
  .awvalid           (m_axi_awvalid),
  .awready           (m_axi_awready),
  .awid              (m_axi_awid),
  .awaddr            (m_axi_awaddr),
  .awlen             (m_axi_awlen),
  .awsize            (m_axi_awsize),
  .awburst           (m_axi_awburst),
  .wvalid            (m_axi_wvalid),
  .wready            (m_axi_wready),
  .wdata             (m_axi_wdata),
  .wstrb             (m_axi_wstrb),
  .wlast             (m_axi_wlast),
  .bvalid            (m_axi_bvalid),
  .bready            (m_axi_bready),
`endif
  .snap_req_valid    (snap_bus.req_valid),
  .snap_req_ready    (snap_bus.req_ready),
  .snap_req          (snap_bus.req),
  .snap_beat_valid   (snap_bus.beat_valid),
  .snap_beat_ready   (snap_bus.beat_ready),
  .snap_beat_tag     (snap_bus.beat_tag),
  .snap_beat_samples (snap_bus.beat_samples),
  .snap_beat_count   (snap_bus.beat_count),
  .snap_beat_last    (snap_bus.beat_last),
  .snap_beat_error   (snap_bus.beat_error),
  .block_valid       (block_bus.valid),
  .block_ready       (block_bus.ready),
  .block_cmd         (block_bus.cmd),
  .slot_valid        (slot_bus.valid),
  .slot_ready        (slot_bus.ready),
  .slot_cmd          (slot_bus.cmd),
  .wipe_valid        (wipe_bus.valid),
  .wipe_ready        (wipe_bus.ready),
  .wipe_hdr          (wipe_bus.hdr),
  .wipe_data         (wipe_bus.data),
  .wipe_last         (wipe_bus.last),
  .fft_in_valid      (fft_in_bus.valid),
  .fft_in_ready      (fft_in_bus.ready),
  .fft_in_hdr        (fft_in_bus.hdr),
  .fft_in_data       (fft_in_bus.data),
  .fft_in_last       (fft_in_bus.last),
  .fft_out_valid     (fft_out_bus.valid),
  .fft_out_ready     (fft_out_bus.ready),
  .fft_out_hdr       (fft_out_bus.hdr),
  .fft_out_data      (fft_out_bus.data),
  .fft_out_last      (fft_out_bus.last),
  .plane_hdr_valid   (plane_bus.hdr_valid),
  .plane_hdr_ready   (plane_bus.hdr_ready),
  .plane_hdr         (plane_bus.hdr),
  .plane_wr_ready    (plane_bus.wr_ready),
  .plane_wr_valid    (plane_bus.wr_valid),
  .plane_wr_plane    (plane_bus.wr_plane),
  .plane_wr_index    (plane_bus.wr_index),
  .plane_wr_data     (plane_bus.wr_data),
  .plane_end_valid   (plane_bus.end_valid),
  .plane_end_ready   (plane_bus.end_ready),
  .plane_end_tag     (plane_bus.end_tag),
  .result_valid      (result_bus.valid),
  .result_ready      (result_bus.ready),
  .result            (result_bus.result),
  .record_valid      (record_bus.valid),
  .record_ready      (record_bus.ready),
  .record            (record_bus.record),
  .job_start_valid   (job_bus.start_valid),
  .job_start_ready   (job_bus.start_ready),
  .job_start_tag     (job_bus.start_tag),
  .job_bin_valid     (job_bus.bin_valid),
  .job_end_valid     (job_bus.end_valid),
  .job_end_ready     (job_bus.end_ready),
  .job_end_tag       (job_bus.end_tag),
  .job_done_valid    (job_bus.done_valid),
  .code_valid        (code_bus.valid),
  .code_ready        (code_bus.ready),
  .code_payload      ({code_bus.set, code_bus.word, code_bus.data}),
  .submit_valid      (submit_bus.valid),
  .submit_done       (submit_bus.done),
  .submit_payload    ({submit_bus.ctx, submit_bus.words}),
  .capture_valid     (capture_bus.valid),
  .capture_done      (capture_bus.done),
  .capture_payload   ({capture_bus.release_slots, capture_bus.ctx, capture_bus.slots}),
  .kill_valid        (kill_bus.valid),
  .error_valid       (error_bus.valid)
);

// =============================================================================
// Known outputs, armed by +SBK_KNOWN_OUTPUTS
// =============================================================================

bind `SBK_TB_TOP sbk_top_known_checker #(
`ifdef SBK_TB_RX
  .OFFLOAD (1'b0)
`else
  .OFFLOAD (1'b1)
`endif
) u_top_known_checker (
  .core_clk   (core_clk),
  .core_rst_n (core_rst_n),
  .psel       (psel),
  .penable    (penable),
  .pwrite     (pwrite),
  .pready     (pready),
  .prdata     (prdata),
  .pslverr    (pslverr),
  .irq        (irq),
`ifdef SBK_TB_RX
  .arvalid    (1'b0),
  .arid       (4'd0),
  .araddr     (40'd0),
  .arlen      (8'd0),
  .arsize     (3'd0),
  .arburst    (2'd0),
  .arlock     (1'b0),
  .arcache    (4'd0),
  .arprot     (3'd0),
  .arqos      (4'd0),
  .rready     (1'b0),
  .awvalid    (1'b0),
  .awid       (4'd0),
  .awaddr     (40'd0),
  .awlen      (8'd0),
  .awsize     (3'd0),
  .awburst    (2'd0),
  .awlock     (1'b0),
  .awcache    (4'd0),
  .awprot     (3'd0),
  .awqos      (4'd0),
  .wvalid     (1'b0),
  .wdata      (128'd0),
  .wstrb      (16'd0),
  .wlast      (1'b0),
  .bready     (1'b0)
`else
  .arvalid    (m_axi_arvalid),
  .arid       (m_axi_arid),
  .araddr     (m_axi_araddr),
  .arlen      (m_axi_arlen),
  .arsize     (m_axi_arsize),
  .arburst    (m_axi_arburst),
  .arlock     (m_axi_arlock),
  .arcache    (m_axi_arcache),
  .arprot     (m_axi_arprot),
  .arqos      (m_axi_arqos),
  .rready     (m_axi_rready),
  .awvalid    (m_axi_awvalid),
  .awid       (m_axi_awid),
  .awaddr     (m_axi_awaddr),
  .awlen      (m_axi_awlen),
  .awsize     (m_axi_awsize),
  .awburst    (m_axi_awburst),
  .awlock     (m_axi_awlock),
  .awcache    (m_axi_awcache),
  .awprot     (m_axi_awprot),
  .awqos      (m_axi_awqos),
  .wvalid     (m_axi_wvalid),
  .wdata      (m_axi_wdata),
  .wstrb      (m_axi_wstrb),
  .wlast      (m_axi_wlast),
  .bready     (m_axi_bready)
`endif
);

`undef SBK_TB_TOP
