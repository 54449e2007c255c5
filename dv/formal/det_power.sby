[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top chb_det_power chb_pkg.sv chb_acq_pkg.sv chb_det_pkg.sv chb_det_power.sv
read_slang --top chb_det_power_fv chb_pkg.sv chb_acq_pkg.sv chb_det_pkg.sv chb_det_power_fv.sv
prep -top chb_det_power_fv

[files]
rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_det_pkg.sv
rtl/chb_det_power.sv
dv/formal/chb_det_power_fv.sv
