[tasks]
tracking_bmc tracking bmc
tracking_cover tracking cover
measurement_bmc measurement bmc
measurement_cover measurement cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top chb_host_master -GTABLE=2 -GTAG_DEPTH=8 chb_pkg.sv chb_fifo.sv chb_host_master.sv
tracking: read_slang -DCHB_FV_ELABORATED --top chb_host_master_fv -GRING=0 chb_pkg.sv chb_host_master_fv.sv
measurement: read_slang -DCHB_FV_ELABORATED --top chb_host_master_fv -GRING=1 chb_pkg.sv chb_host_master_fv.sv
prep -top chb_host_master_fv

[files]
rtl/chb_pkg.sv
rtl/common/chb_fifo.sv
rtl/chb_host_master.sv
dv/formal/chb_host_master_fv.sv
