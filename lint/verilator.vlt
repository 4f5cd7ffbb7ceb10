`verilator_config

// The package holds the constants of every build and the whole register map, so each build
// leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/hdp_pkg.sv"

// The C++ model escapes these member names, and the names follow the completion record and the
// job abort of the specification.
lint_off -rule SYMRSVDWORD -file "*rtl/hdp_cmd_if.sv" -match "*'compl'*"
lint_off -rule SYMRSVDWORD -file "*rtl/hdp_job_if.sv" -match "*'abort'*"

// The sequencer tracks the arm through its own state, so this interface member is for the bound
// checkers and the testbench.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdp_bank_if.sv" -match "*'armed'*"
