`verilator_config

// Line and branch coverage is counted on the design only. The bound checkers, the macro models and
// the bench harnesses are left uninstrumented.
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/macros/*"
coverage_off -file "*dv/*"

// The seed and constant ROMs are generated tables, whose entries are data rather than branches.
// Instrumented, each of the 192 entries of the CFR seed ROM becomes a counted branch, so Verilator
// can no longer turn the case into a table and emits a nested decision tree per CFR stage instance,
// which took the compiler over half an hour on the top-level bench.
coverage_off -file "*rtl/hdp_cfr_rsqrt_rom.sv"
coverage_off -file "*rtl/hdp_solve_rom.sv"
