[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top chb_sync_pulse -GSTAGES=2 chb_sync_bit.sv chb_sync_pulse.sv
read_slang -DCHB_FV_ELABORATED --top chb_sync_pulse_fv -GSTAGES=2 chb_sync_pulse_fv.sv
prep -top chb_sync_pulse_fv

[files]
rtl/common/chb_sync_bit.sv
rtl/common/chb_sync_pulse.sv
dv/formal/chb_sync_pulse_fv.sv
