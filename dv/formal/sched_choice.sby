[tasks]
choice2 choice
choice3 choice
choice4 choice
choice8 choice
starve2 starve
starve3 starve
starve4 starve

[options]
mode prove
choice: depth 6
starve: depth 8

[engines]
smtbmc yices

[script]
choice2: read_slang -DSYNTHESIS --top chb_sched_tree_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_tree_fv.sv
choice3: read_slang -DSYNTHESIS --top chb_sched_tree_fv -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_tree_fv.sv
choice4: read_slang -DSYNTHESIS --top chb_sched_tree_fv -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_tree_fv.sv
choice8: read_slang -DSYNTHESIS --top chb_sched_tree_fv -GCHANNELS=8 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_tree_fv.sv
starve2: read_slang -DSYNTHESIS --top chb_sched_starve_fv -GCHANNELS=2 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_starve_fv.sv
starve3: read_slang -DSYNTHESIS --top chb_sched_starve_fv -GCHANNELS=3 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_starve_fv.sv
starve4: read_slang -DSYNTHESIS --top chb_sched_starve_fv -GCHANNELS=4 chb_pkg.sv chb_sched_pkg.sv chb_sched_tree.sv chb_sched_starve_fv.sv
choice: prep -top chb_sched_tree_fv
starve: prep -top chb_sched_starve_fv

[files]
rtl/chb_pkg.sv
rtl/chb_sched_pkg.sv
rtl/chb_sched_tree.sv
dv/formal/chb_sched_tree_fv.sv
dv/formal/chb_sched_starve_fv.sv
