rtl/common/tbr_sync.sv
rtl/common/tbr_async_fifo.sv
dv/units/common/tb_async_fifo_env.sv
dv/units/common/tb_async_fifo.sv
