rtl/common/chb_sync_bit.sv
rtl/common/chb_async_fifo.sv
dv/unit/tb_async_fifo.sv
