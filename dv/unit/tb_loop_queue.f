rtl/common/chb_ram_1r1w.sv
rtl/common/chb_ram_queue.sv
dv/unit/tb_loop_queue.sv
