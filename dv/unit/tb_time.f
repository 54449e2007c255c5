rtl/chb_pkg.sv
rtl/common/chb_sync_bit.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_1r1w.sv
rtl/chb_time_gray.sv
rtl/chb_time_base.sv
rtl/chb_time_pps.sv
rtl/chb_time_mark.sv
rtl/chb_time_epoch.sv
rtl/chb_time.sv
dv/unit/tb_time.sv
