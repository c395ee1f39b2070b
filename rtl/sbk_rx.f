rtl/sbk_pkg.sv
rtl/fft/sbk_fft_pkg.sv
rtl/wipe/sbk_wipe_pkg.sv
rtl/xmul/sbk_xmul_pkg.sv
rtl/comb/sbk_comb_pkg.sv
rtl/regs/sbk_regs_pkg.sv
rtl/if/sbk_apb_if.sv
rtl/if/sbk_axi_rd_if.sv
rtl/if/sbk_axi_wr_if.sv
rtl/if/sbk_block_if.sv
rtl/if/sbk_capture_if.sv
rtl/if/sbk_code_if.sv
rtl/if/sbk_ctx_if.sv
rtl/if/sbk_error_if.sv
rtl/if/sbk_fe_if.sv
rtl/if/sbk_frame_if.sv
rtl/if/sbk_job_if.sv
rtl/if/sbk_kill_if.sv
rtl/if/sbk_plane_if.sv
rtl/if/sbk_record_if.sv
rtl/if/sbk_result_if.sv
rtl/if/sbk_slot_if.sv
rtl/if/sbk_snap_if.sv
rtl/if/sbk_submit_if.sv
rtl/common/sbk_clock_gate.sv
rtl/common/sbk_ram_sp.sv
rtl/common/sbk_ram_tp.sv
rtl/common/sbk_sync.sv
rtl/ingest/sbk_async_fifo.sv
rtl/ingest/sbk_ingest_link.sv
rtl/ingest/sbk_ingest_rx.sv
rtl/ingest/sbk_ingest_rx_read.sv
rtl/wipe/sbk_farrow.sv
rtl/wipe/sbk_nco_table.sv
rtl/wipe/sbk_stream_fifo.sv
rtl/wipe/sbk_wipe.sv
rtl/wipe/sbk_wipe_setup.sv
rtl/wipe/sbk_wipe_window.sv
rtl/fft/sbk_fft_frames.sv
rtl/fft/sbk_fft.sv
rtl/fft/sbk_fft_cross.sv
rtl/fft/sbk_fft_delay.sv
rtl/fft/sbk_fft_rotate.sv
rtl/fft/sbk_fft_sdf.sv
rtl/fft/sbk_fft_twiddle.sv
rtl/fft/sbk_fft_twiddle_rom.sv
rtl/xmul/sbk_xmul.sv
rtl/xmul/sbk_xmul_code_store.sv
rtl/xmul/sbk_xmul_feed.sv
rtl/xmul/sbk_xmul_frame_queue.sv
rtl/xmul/sbk_xmul_interlock.sv
rtl/xmul/sbk_xmul_product.sv
rtl/xmul/sbk_xmul_sequencer.sv
rtl/xmul/sbk_xmul_spectrum_store.sv
rtl/xmul/sbk_xmul_window.sv
rtl/comb/sbk_comb.sv
rtl/comb/sbk_comb_acc_lane.sv
rtl/comb/sbk_comb_control.sv
rtl/comb/sbk_comb_float.sv
rtl/comb/sbk_comb_noise.sv
rtl/comb/sbk_comb_full_lane.sv
rtl/comb/sbk_comb_full.sv
rtl/comb/sbk_comb_operands.sv
rtl/comb/sbk_comb_order.sv
rtl/comb/sbk_comb_planes.sv
rtl/comb/sbk_comb_setup.sv
rtl/comb/sbk_comb_square.sv
rtl/comb/sbk_comb_slot.sv
rtl/comb/sbk_comb_stage1.sv
rtl/comb/sbk_comb_stage2.sv
rtl/comb/sbk_comb_trial_lane.sv
rtl/comb/sbk_comb_group.sv
rtl/peak/sbk_peak.sv
rtl/peak/sbk_peak_insert.sv
rtl/peak/sbk_peak_filter.sv
rtl/peak/sbk_peak_threshold.sv
rtl/sched/sbk_sched.sv
rtl/sched/sbk_sched_check.sv
rtl/sched/sbk_sched_job.sv
rtl/sched/sbk_sched_step.sv
rtl/regs/sbk_regs.sv
rtl/regs/sbk_regs_park.sv
rtl/regs/sbk_regs_counters.sv
rtl/regs/sbk_regs_ring_rx.sv
rtl/top/sbk_top_rx.sv
