rtl/chb_pkg.sv
rtl/common/chb_ram_sp.sv
rtl/common/chb_fifo.sv
rtl/chb_code_pkg.sv
rtl/chb_corr_pkg.sv
rtl/chb_code_cfg.sv
rtl/chb_code_arb.sv
rtl/chb_code_prime.sv
rtl/chb_code_gen.sv
rtl/chb_code_taps.sv
rtl/chb_code.sv
rtl/chb_corr_nco.sv
rtl/chb_corr_acc.sv
rtl/chb_corr_ctx.sv
rtl/chb_corr_latch.sv
rtl/chb_corr.sv
dv/unit/tb_corr_code.sv
