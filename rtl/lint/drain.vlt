`verilator_config
// Lint waivers of the AHB burst drain engine for -Wall. Each names its reason.

// The package holds the engine's register map, field positions and AMBA
// codes; each unit uses only its part of them.
lint_off -rule UNUSEDPARAM -file "*/elver_drain_pkg.sv"

// APB transfers are whole words: PADDR[1:0] selects a byte lane and is
// ignored by the register decode.
lint_off -rule UNUSEDSIGNAL -file "*/elver_drain_regs.sv" -match "*'apb_paddr_i'[1:0]*"

// The burst buffer's RAM wrapper has a memory test port that no memory test
// reaches: it is tied off and its read data left unread.
lint_off -rule UNUSEDSIGNAL -file "*/elver_drain_ctrl.sv" -match "*'buf_test_rdata'*"
