# Cover run of the arbiter harness: a tie, an end and a start in one cycle, a cross-transport ABORT each way and after the owner ends, an ABORT byte later in a refused frame, a regrant.
[options]
mode cover
depth 10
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
