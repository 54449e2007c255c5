[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions --top chb_fifo -GWIDTH=2 -GDEPTH=3 chb_fifo.sv
depth4: read_slang --ignore-assertions --top chb_fifo -GWIDTH=2 -GDEPTH=4 chb_fifo.sv
depth3: read_slang -DCHB_FV_ELABORATED --top chb_fifo_fv -GDEPTH=3 chb_fifo_fv.sv
depth4: read_slang -DCHB_FV_ELABORATED --top chb_fifo_fv -GDEPTH=4 chb_fifo_fv.sv
prep -top chb_fifo_fv

[files]
rtl/common/chb_fifo.sv
dv/formal/chb_fifo_fv.sv
