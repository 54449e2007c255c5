rtl/chb_pkg.sv
rtl/chb_code_pkg.sv
rtl/chb_corr_pkg.sv
rtl/chb_sched_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_acq_core_pkg.sv
rtl/chb_fft_pkg.sv
rtl/chb_det_pkg.sv
rtl/common/chb_async_fifo.sv
rtl/common/chb_clock_gate.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_1r1w.sv
rtl/common/chb_ram_queue.sv
rtl/common/chb_ram_sp.sv
rtl/common/chb_sync_bit.sv
rtl/common/chb_sync_data.sv
rtl/chb_acq.sv
rtl/chb_acq_cap.sv
rtl/chb_acq_code.sv
rtl/chb_acq_fold.sv
rtl/chb_acq_mul.sv
rtl/chb_acq_regs.sv
rtl/chb_acq_rows.sv
rtl/chb_acq_seq.sv
rtl/chb_buf.sv
rtl/chb_buf_ring.sv
rtl/chb_code.sv
rtl/chb_code_arb.sv
rtl/chb_code_cfg.sv
rtl/chb_code_gen.sv
rtl/chb_code_prime.sv
rtl/chb_code_taps.sv
rtl/chb_corr_ctx.sv
rtl/chb_corr_latch.sv
rtl/chb_corr.sv
rtl/chb_corr_acc.sv
rtl/chb_corr_nco.sv
rtl/chb_det.sv
rtl/chb_det_accum.sv
rtl/chb_det_add.sv
rtl/chb_det_hand.sv
rtl/chb_det_peak.sv
rtl/chb_det_power.sv
rtl/chb_det_thresh.sv
rtl/chb_fe.sv
rtl/chb_fe_core.sv
rtl/chb_fe_hist.sv
rtl/chb_fe_path.sv
rtl/chb_fe_smp.sv
rtl/chb_host.sv
rtl/chb_host_axil.sv
rtl/chb_host_dumpq.sv
rtl/chb_host_master.sv
rtl/chb_host_recmux.sv
rtl/chb_host_regs.sv
rtl/chb_host_ring.sv
rtl/chb_reg_null.sv
rtl/chb_sched.sv
rtl/chb_sched_build.sv
rtl/chb_sched_ctx.sv
rtl/chb_sched_issue.sv
rtl/chb_sched_judge.sv
rtl/chb_sched_prog.sv
rtl/chb_sched_stat.sv
rtl/chb_sched_tree.sv
rtl/chb_time.sv
rtl/chb_time_base.sv
rtl/chb_time_epoch.sv
rtl/chb_time_gray.sv
rtl/chb_time_mark.sv
rtl/chb_time_pps.sv
rtl/chb_fft_twiddle.sv
rtl/chb_fft_delay.sv
rtl/chb_fft_bf.sv
rtl/chb_fft_rot.sv
rtl/chb_fft_pipe.sv
rtl/chb_fft_prod.sv
rtl/chb_fft_cache.sv
rtl/chb_fft.sv
rtl/chb_top.sv
