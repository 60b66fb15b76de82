rtl/elver_pkg.sv
rtl/elver_push_if.sv
rtl/elver_capr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_ram_1r1w.sv
rtl/elver_cap_fifo.sv
tests/unit/tb_cap_fifo.sv
