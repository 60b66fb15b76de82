# Fetch unit: loop stack depth and no fetch bubble, proved by k-induction with the program RAM read data free.
[options]
mode prove
timeout 120
depth 12

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_prog_if.sv elver_instr_if.sv elver_mtest_if.sv elver_ram_1r1w.sv elver_seq_fetch.sv elver_seq_fetch_fv.sv --top elver_seq_fetch_fv
prep -top elver_seq_fetch_fv
flatten
# The RAM read data is free on every read: any program memory contents.
cutpoint w:u_seq_fetch.u_prog_ram.rdata_q
opt_clean

[files]
rtl/elver_pkg.sv
rtl/elver_prog_if.sv
rtl/elver_instr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_ram_1r1w.sv
rtl/elver_seq_fetch.sv
formal/elver_seq_fetch_fv.sv
