rtl/chb_pkg.sv
rtl/chb_itf_pkg.sv
rtl/chb_itf_table_pkg.sv
dv/sim/chb_sync_bit.sv
+define+CHB_SYNC_JITTER
rtl/common/chb_sync_data.sv
rtl/common/chb_async_fifo.sv
rtl/chb_itf_notch.sv
rtl/chb_itf.sv
rtl/chb_fe_path.sv
rtl/chb_fe_hist.sv
rtl/chb_fe_smp.sv
rtl/chb_fe_core.sv
rtl/chb_fe.sv
dv/unit/tb_fe_bench.sv
dv/unit/tb_fe.sv
