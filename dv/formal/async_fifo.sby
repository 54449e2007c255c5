[options]
mode prove
multiclock on

[engines]
abc pdr

# The entry has the front end's fields at one bit a word: a two-bit index, two main words and
# two wide words. No control of the FIFO reads its data, and every bit of an entry is written and
# read under the same address and enable, so the proof holds for fields of any width.
[script]
read_slang --ignore-assertions --top chb_async_fifo -GWIDTH=6 -GADDR_W=2 chb_sync_bit.sv chb_async_fifo.sv
proc
flatten
expose chb_async_fifo/w:wr_gray_r chb_async_fifo/w:rd_gray_r
read_slang -DCHB_FV_EXPOSED --top chb_async_fifo_fv chb_async_fifo_fv.sv
prep -top chb_async_fifo_fv

[files]
rtl/common/chb_sync_bit.sv
rtl/common/chb_async_fifo.sv
dv/formal/chb_async_fifo_fv.sv
