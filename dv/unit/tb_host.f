rtl/chb_pkg.sv
rtl/common/chb_sync_bit.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_1r1w.sv
rtl/common/chb_ram_queue.sv
rtl/chb_host_axil.sv
rtl/chb_host_regs.sv
rtl/chb_host_ring.sv
rtl/chb_host_recmux.sv
rtl/chb_host_dumpq.sv
rtl/chb_host_master.sv
rtl/chb_host.sv
dv/unit/tb_host.sv
