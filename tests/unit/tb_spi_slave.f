rtl/elver_pkg.sv
rtl/elver_cmd_if.sv
rtl/elver_sync.sv
rtl/elver_spi_slave.sv
tests/unit/tb_spi_slave.sv
