rtl/chb_pkg.sv
rtl/common/chb_ram_1r1w.sv
rtl/chb_sched_pkg.sv
rtl/chb_sched_ctx.sv
rtl/chb_sched_judge.sv
rtl/chb_sched_tree.sv
rtl/chb_sched_build.sv
rtl/chb_sched_issue.sv
rtl/chb_sched_prog.sv
rtl/chb_sched_stat.sv
rtl/chb_sched.sv
dv/unit/tb_sched.sv
