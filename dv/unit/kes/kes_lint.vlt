`verilator_config
// Lint waivers of the ev_kes unit lint, each with its reason

// The shared package declares items for every unit, so most are unused in one unit's lint
lint_off -rule UNUSEDPARAM -file "*/ev_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ev_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/ev_pkg.sv"

// A store of 2^15 symbols makes the bank array's upper tile-width check constant
lint_off -rule CMPCONST -file "*/ev_bank_array.sv"
