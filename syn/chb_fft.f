rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_fft_pkg.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_sp.sv
rtl/chb_fft_twiddle.sv
rtl/chb_fft_delay.sv
rtl/chb_fft_bf.sv
rtl/chb_fft_rot.sv
rtl/chb_fft_pipe.sv
rtl/chb_fft_prod.sv
rtl/chb_fft_cache.sv
rtl/chb_fft.sv
