`verilator_config

// Lint waivers, one reason each

// The correction stage takes the whole codeword to match the syndrome stage's port list.
// Its check bits are already folded into the syndrome, so only the data bits are read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bzd_secded_fix.sv" -match "*'code_i'*"

// The package holds constants for every unit, the register header and the testbenches,
// so a build need not read each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bzd_pkg.sv"

// Package functions take whole address, set or entry fields and each reads only its part.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bzd_pkg.sv" -match "*function variable*"

// Registers are written as whole words and the slice has no secure or privileged space,
// so the APB byte strobes and protection bits are carried by the port but not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bzd_apb_if.sv" -match "*'pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bzd_apb_if.sv" -match "*'pprot'*"
