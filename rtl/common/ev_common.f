rtl/common/ev_fifo.sv
rtl/common/ev_ram_1p.sv
rtl/common/ev_clock_gate.sv
rtl/common/ev_reset_sync.sv
rtl/common/ev_sync.sv
rtl/common/ev_id_ctx.sv
