`verilator_config
// Lint waivers of the ev_loc unit lint, each with its reason

// The shared packages declare items for every unit, so most are unused in one unit's lint
lint_off -rule UNUSEDPARAM -file "*/ev_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ev_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/ev_pkg.sv"

// The table package serves both field sizes, and one build reads only one of them
lint_off -rule UNUSEDPARAM -file "*/ev_twid_table_pkg.sv"

// The bank array's tile-width check is constant when the store holds exactly 2^15 symbols
lint_off -rule CMPCONST -file "*/ev_bank_array.sv"
