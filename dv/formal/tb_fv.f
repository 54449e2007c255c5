rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_acq_core_pkg.sv
rtl/chb_fft_pkg.sv
rtl/chb_det_pkg.sv
rtl/common/chb_ram_sp.sv
rtl/common/chb_ram_1r1w.sv
rtl/common/chb_sync_bit.sv
rtl/common/chb_async_fifo.sv
rtl/common/chb_fifo.sv
rtl/common/chb_sync_data.sv
rtl/chb_host_master.sv
rtl/chb_buf_ring.sv
rtl/chb_buf.sv
rtl/chb_fft_cache.sv
rtl/chb_acq_fold.sv
rtl/chb_fft_prod.sv
rtl/chb_fft.sv
dv/formal/chb_fft_pipe_delay.sv
rtl/chb_det_power.sv
rtl/chb_sched_pkg.sv
rtl/chb_sched_ctx.sv
rtl/chb_sched_judge.sv
rtl/chb_sched_tree.sv
rtl/chb_sched_build.sv
rtl/chb_sched_issue.sv
rtl/chb_sched_prog.sv
rtl/chb_sched_stat.sv
rtl/chb_sched.sv
dv/formal/chb_async_fifo_fv.sv
dv/formal/chb_fifo_fv.sv
dv/formal/chb_sync_data_fv.sv
dv/formal/chb_host_master_fv.sv
dv/formal/chb_fft_cache_fv.sv
dv/formal/chb_sched_ctx_fv.sv
dv/formal/chb_fft_fv.sv
dv/formal/chb_acq_fold_fv.sv
dv/formal/chb_det_power_fv.sv
dv/formal/chb_sched_fv.sv
dv/formal/chb_sched_tree_fv.sv
dv/formal/chb_sched_starve_fv.sv
dv/formal/chb_buf_fv.sv
dv/formal/tb_fv.sv
