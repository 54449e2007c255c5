rtl/chb_pkg.sv
rtl/chb_code_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_acq_core_pkg.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_sp.sv
rtl/chb_buf_ring.sv
rtl/chb_buf.sv
rtl/chb_acq_mul.sv
rtl/chb_acq_regs.sv
rtl/chb_acq_seq.sv
rtl/chb_acq_cap.sv
rtl/chb_acq_code.sv
rtl/chb_acq_rows.sv
rtl/chb_acq_fold.sv
rtl/chb_acq.sv
dv/unit/tb_acq.sv
