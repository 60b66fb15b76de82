rtl/checkers/elver_top_chk.sv
rtl/checkers/elver_seq_fetch_chk.sv
rtl/checkers/elver_ram_1r1w_chk.sv
rtl/checkers/elver_cap_fifo_chk.sv
rtl/checkers/elver_host_chk.sv
rtl/checkers/elver_spi_slave_chk.sv
rtl/checkers/elver_cover_chk.sv
rtl/checkers/elver_timebase_chk.sv
rtl/checkers/elver_seq_busy_chk.sv
rtl/checkers/elver_binds.sv
rtl/checkers/timebase_binds.sv
rtl/checkers/elver_ext_stop_chk.sv
rtl/checkers/ext_stop_binds.sv
