[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top chb_fft -GMIN_FRAME_W=1 -GFRAMES=4 chb_pkg.sv chb_acq_pkg.sv chb_fft_pkg.sv chb_fifo.sv chb_ram_sp_none.sv chb_fft_cache.sv chb_fft_pipe_delay.sv chb_fft_prod.sv chb_fft.sv
proc
flatten
expose chb_fft/w:access_r chb_fft/w:fill_done
read_slang -DCHB_FV_EXPOSED --top chb_fft_fv chb_pkg.sv chb_acq_pkg.sv chb_fft_pkg.sv chb_fft_fv.sv
prep -top chb_fft_fv
memory_map

[files]
rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_fft_pkg.sv
rtl/common/chb_fifo.sv
rtl/chb_fft_cache.sv
rtl/chb_fft_prod.sv
rtl/chb_fft.sv
dv/formal/chb_fft_pipe_delay.sv
dv/formal/chb_fft_fv.sv

# The spectrum memory holds no control state, so it is replaced by one whose read data is zero.
[file chb_ram_sp_none.sv]
module chb_ram_sp #(
    parameter int DEPTH = 2,
    parameter int WIDTH = 1
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);
  assign o_rdata = '0;
endmodule
