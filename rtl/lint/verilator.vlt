`verilator_config
// Every waiver names its reason

// The shared package defines the whole interface, and not every unit uses every constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lk_pkg.sv"

// The event field is named after the customer's counter, not after the C++ keyword
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/lk_pkg.sv" -match "*override*"

// Simulation-only views of the whole history and return stack, read by the testbench through
// hierarchical references
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/lk_hist_ghist.sv" -match "*history_view*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/lk_ras_ind_stack.sv" -match "*stack_view*"
