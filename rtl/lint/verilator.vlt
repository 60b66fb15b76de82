`verilator_config
// Lint waivers of elver-seq for -Wall. Each waiver names its reason.

// The package holds the constants of the whole block (ISA codes, record bit
// positions, sizes); every unit imports it and no unit uses all of them.
lint_off -rule UNUSEDPARAM -file "*/elver_pkg.sv"

// busy is read only by the bound checkers, which are not part of this build.
lint_off -rule UNUSEDSIGNAL -file "*/elver_dac_if.sv" -match "*'busy'*"

// abort is the host command's name in the specification; Verilator renames
// the symbol in the C++ it generates, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*/elver_ctrl_if.sv" -match "*'abort'*"


// elver_top has no drain engine: the owner output of the capture read switch
// is left unread there (the system top reads it).
lint_off -rule UNUSEDSIGNAL -file "*/elver_top.sv" -match "*'drain_owner'*"

// SRAM macro build (ELVER_SRAM_MACROS) of the RAM wrapper: the macros' port
// A only writes, so its data output never changes; it is left unread on
// purpose.
lint_off -rule UNUSEDSIGNAL -file "*/elver_ram_1r1w.sv" -match "*'write_port_dout'*"

// Companion hooks of the core tied off (elver_top, and the system top for the
// hooks whose companion is not attached yet): nothing reads the time-load
// port's time registers and host-load flag or a memory test port's read data.
lint_off -rule UNUSEDSIGNAL -file "*/elver_tload_if.sv" -match "*'coarse'*"
lint_off -rule UNUSEDSIGNAL -file "*/elver_tload_if.sv" -match "*'fine'*"
lint_off -rule UNUSEDSIGNAL -file "*/elver_tload_if.sv" -match "*'presc'*"
lint_off -rule UNUSEDSIGNAL -file "*/elver_tload_if.sv" -match "*'host_load'*"
lint_off -rule UNUSEDSIGNAL -file "*/elver_mtest_if.sv" -match "*'rdata'*"

// The system package holds the whole APB address map; the system top uses
// the regions of the companions attached so far.
lint_off -rule UNUSEDPARAM -file "*/elver_sys_pkg.sv"
