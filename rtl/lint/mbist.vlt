`verilator_config
// Lint waivers of the March memory BIST for -Wall. Each names its reason.

// APB transfers are whole words: PADDR[1:0] selects a byte lane and is
// ignored by the register decode.
lint_off -rule UNUSEDSIGNAL -file "*/elver_mbist_regs.sv" -match "*'apb_paddr_i'[1:0]*"
