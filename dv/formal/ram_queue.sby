[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions --top chb_ram_queue -GDEPTH=3 -GWIDTH=2 chb_ram_1r1w.sv chb_ram_queue.sv
depth4: read_slang --ignore-assertions --top chb_ram_queue -GDEPTH=4 -GWIDTH=2 chb_ram_1r1w.sv chb_ram_queue.sv
depth3: read_slang -DCHB_FV_ELABORATED --top chb_ram_queue_fv -GDEPTH=3 chb_ram_queue_fv.sv
depth4: read_slang -DCHB_FV_ELABORATED --top chb_ram_queue_fv -GDEPTH=4 chb_ram_queue_fv.sv
prep -top chb_ram_queue_fv

[files]
rtl/common/chb_ram_1r1w.sv
rtl/common/chb_ram_queue.sv
dv/formal/chb_ram_queue_fv.sv
