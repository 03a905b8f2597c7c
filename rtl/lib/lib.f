onx_sync.sv
onx_reset_sync.sv
onx_ram_1p.sv
onx_ram_1r1w.sv
onx_ram_2c.sv
onx_clk_gate.sv
onx_pulse_sync.sv
onx_cfg_sync.sv
onx_word_sync.sv
onx_fifo.sv
onx_skid.sv
onx_cdc_restart.sv
onx_async_fifo.sv
