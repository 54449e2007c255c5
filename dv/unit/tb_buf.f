rtl/chb_pkg.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_sp.sv
rtl/chb_buf_ring.sv
rtl/chb_buf.sv
dv/unit/tb_buf.sv
