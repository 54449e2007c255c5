[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top chb_async_fifo -GWIDTH=2 -GADDR_W=2 chb_sync_bit.sv chb_async_fifo.sv
proc
flatten
expose chb_async_fifo/w:wr_gray_r chb_async_fifo/w:rd_gray_r
read_slang -DCHB_FV_EXPOSED --top chb_async_fifo_fv chb_async_fifo_fv.sv
prep -top chb_async_fifo_fv

[files]
rtl/common/chb_sync_bit.sv
rtl/common/chb_async_fifo.sv
dv/formal/chb_async_fifo_fv.sv
