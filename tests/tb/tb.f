tests/tb/tb_adc.sv
tests/tb/tb_dac.sv
tests/tb/tb_top.sv
