rtl/elver_pkg.sv
rtl/elver_prog_if.sv
rtl/elver_instr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_ram_1r1w.sv
rtl/elver_seq_fetch.sv
tests/unit/tb_seq_fetch.sv
