# Command-port arbiter between two free front ends: one owner, only its events at the core, refused frames start no command, ABORT only on the command byte of a refused frame; k-induction.
[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang elver_cmd_if.sv elver_cmd_arb.sv elver_cmd_arb_fv.sv --top elver_cmd_arb_fv
prep -top elver_cmd_arb_fv

[files]
rtl/elver_cmd_if.sv
rtl/jtag/elver_cmd_arb.sv
formal/elver_cmd_arb_fv.sv
