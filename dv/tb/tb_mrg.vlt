`verilator_config

// Each test task is compiled as a function of its own (no_inline_task), so
// that the compiler can build the tests in parallel. Verilator refuses such
// a task when it writes variables of the module, as every test does.
lint_off -rule IMPURE -file "*dv/tb/tb_mrg_tests*.svh"
