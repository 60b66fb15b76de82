# Cover run of the single-OE harness: a channel enable and the HK enable reach low.
[options]
timeout 120
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_adc_if.sv elver_adc_port.sv elver_single_oe_fv.sv --top elver_single_oe_fv
prep -top elver_single_oe_fv

[files]
rtl/elver_pkg.sv
rtl/elver_adc_if.sv
rtl/elver_adc_port.sv
formal/elver_single_oe_fv.sv
