# Reset, ABORT and the external stop request to the safe state, proved by k-induction on exec, ADC port and DAC serializer.
[options]
timeout 120
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_instr_if.sv elver_ctrl_if.sv elver_adc_if.sv elver_dac_if.sv elver_time_if.sv elver_push_if.sv elver_sync.sv elver_seq_exec.sv elver_adc_port.sv elver_dac_ser.sv elver_safe_state_fv.sv --top elver_safe_state_fv
prep -top elver_safe_state_fv

[files]
rtl/elver_pkg.sv
rtl/elver_instr_if.sv
rtl/elver_ctrl_if.sv
rtl/elver_dac_if.sv
rtl/elver_time_if.sv
rtl/elver_push_if.sv
rtl/elver_sync.sv
rtl/elver_seq_exec.sv
rtl/elver_dac_ser.sv
rtl/elver_adc_if.sv
rtl/elver_adc_port.sv
formal/elver_safe_state_fv.sv
