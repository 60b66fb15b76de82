tests/tb/tb_bench_pkg.sv
tests/tb/tb_spi_if.sv
tests/tb/tb_adc.sv
tests/tb/tb_dac.sv
tests/tb/tb_top.sv
