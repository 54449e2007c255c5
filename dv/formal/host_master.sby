[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top chb_host_master -GTABLE=2 -GTAG_DEPTH=8 chb_pkg.sv chb_fifo.sv chb_host_master.sv
read_slang -DCHB_FV_ELABORATED --top chb_host_master_fv chb_pkg.sv chb_host_master_fv.sv
prep -top chb_host_master_fv

[files]
rtl/chb_pkg.sv
rtl/common/chb_fifo.sv
rtl/chb_host_master.sv
dv/formal/chb_host_master_fv.sv
