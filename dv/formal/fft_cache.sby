[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top chb_fft_cache chb_pkg.sv chb_acq_pkg.sv chb_ram_sp_none.sv chb_fft_cache.sv
proc
flatten
expose chb_fft_cache/w:tag_r chb_fft_cache/w:rank_r chb_fft_cache/w:filling_r
read_slang -DCHB_FV_EXPOSED --top chb_fft_cache_fv chb_pkg.sv chb_acq_pkg.sv chb_fft_cache_fv.sv
prep -top chb_fft_cache_fv
memory_map

[files]
rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_fft_cache.sv
dv/formal/chb_fft_cache_fv.sv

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
