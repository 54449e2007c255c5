[tasks]
queue2 queue prove
queue3 queue prove
queue4 queue prove
queue2_cover queue cover
whole2 whole
whole4 whole

[options]
prove: mode prove
cover: mode cover
cover: depth 16
whole: mode bmc
whole2: depth 28
whole4: depth 26

[engines]
prove: abc pdr
cover: smtbmc yices
whole: abc bmc3

[script]
queue2: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
queue2_cover: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
queue3: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
queue4: read_slang --ignore-assertions --top chb_sched_ctx -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx.sv
queue2: read_slang -DCHB_FV_ELABORATED --top chb_sched_ctx_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx_fv.sv
queue2_cover: read_slang -DCHB_FV_ELABORATED --top chb_sched_ctx_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx_fv.sv
queue3: read_slang -DCHB_FV_ELABORATED --top chb_sched_ctx_fv -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx_fv.sv
queue4: read_slang -DCHB_FV_ELABORATED --top chb_sched_ctx_fv -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_ctx_fv.sv
queue: prep -top chb_sched_ctx_fv
whole2: read_slang -DSYNTHESIS --top chb_sched_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_ram_1r1w.sv chb_sched_ctx.sv chb_sched_judge.sv chb_sched_tree.sv chb_sched_build.sv chb_sched_issue.sv chb_sched_prog.sv chb_sched_stat.sv chb_sched.sv chb_sched_fv.sv
whole4: read_slang -DSYNTHESIS --top chb_sched_fv -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_ram_1r1w.sv chb_sched_ctx.sv chb_sched_judge.sv chb_sched_tree.sv chb_sched_build.sv chb_sched_issue.sv chb_sched_prog.sv chb_sched_stat.sv chb_sched.sv chb_sched_fv.sv
whole: prep -top chb_sched_fv
whole: memory_map
whole: opt_clean
whole: setundef -zero -init
whole: chformal -skip 2

[files]
rtl/chb_pkg.sv
rtl/chb_sched_pkg.sv
rtl/common/chb_ram_1r1w.sv
rtl/chb_sched_ctx.sv
rtl/chb_sched_judge.sv
rtl/chb_sched_tree.sv
rtl/chb_sched_build.sv
rtl/chb_sched_issue.sv
rtl/chb_sched_prog.sv
rtl/chb_sched_stat.sv
rtl/chb_sched.sv
dv/formal/chb_sched_ctx_fv.sv
dv/formal/chb_sched_fv.sv
