`verilator_config

// The synchronized reset drives the asynchronous reset pins and, on purpose, also forms the warning
// and gate signals that block RAM enables and captures a cycle before the reset asserts.
lint_off -rule SYNCASYNCNET -file "*rtl/ctrl/bly_reset_sync.sv"

// The MIP table geometry serves bly_mip_table, which the stages instance once MIP joins them.
lint_off -rule UNUSEDPARAM -file "*rtl/xform/bly_xform_pkg.sv" -match "*MIP_ROW*"

// Bound checkers qualify their properties with the synchronized reset in disable iff, which the
// linter counts as a synchronous use of that reset. Checkers are never synthesized.
lint_off -rule SYNCASYNCNET -file "*_checker.sv"

// The MIP table size serves bly_mip_table as well.
lint_off -rule UNUSEDPARAM -file "*rtl/bly_pkg.sv" -match "*MIP_TABLE_BYTES*"

// Decide reads its own CTU copy, so the input unit's whole-entry output for decide is left open
// until fetch drives only the stage copies.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bly_venc_top.sv" -match "*ctubuf_decide_entry*"

// Some widths and latencies of the trellis package serve only the two-position step, which no
// engine of the design instances, or the unit tests.
lint_off -rule UNUSEDPARAM -file "*rtl/quant/bly_trellis_pkg.sv"

// The widths of the full tool set package serve bly_mts_select, which no stage instances yet.
lint_off -rule UNUSEDPARAM -file "*rtl/xform/bly_tools_pkg.sv"

// The engine takes only the size from the TU record that its step returns.
lint_off -rule UNUSEDSIGNAL -file "*rtl/quant/bly_trellis_engine.sv" -match "*step_tu*"
