rtl/chb_pkg.sv
rtl/chb_itf_pkg.sv
rtl/chb_itf_table_pkg.sv
rtl/chb_itf_notch.sv
rtl/chb_itf.sv
rtl/chb_itf_regs.sv
dv/unit/tb_itf.sv
