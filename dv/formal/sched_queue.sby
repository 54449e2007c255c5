[tasks]
channels2 prove
channels3 prove
channels4 prove
channels2_cover channels2 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
channels2: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
channels3: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
channels4: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
channels2: read_slang -DCHB_FV_ELABORATED --top chb_sched_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_fv.sv
channels3: read_slang -DCHB_FV_ELABORATED --top chb_sched_fv -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_fv.sv
channels4: read_slang -DCHB_FV_ELABORATED --top chb_sched_fv -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_fv.sv
prep -top chb_sched_fv

[files]
rtl/chb_pkg.sv
rtl/chb_sched_pkg.sv
rtl/chb_sched_ctx.sv
dv/formal/chb_sched_fv.sv
