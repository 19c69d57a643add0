`verilator_config
// The shared package and interfaces carry fields for every unit. Seen from a
// single unit linted as the top, the far side of each interface is missing,
// so unused and undriven reports on those files are expected.
lint_off -rule UNUSEDPARAM -file "*rtl/common/jv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/common/jv_*_if.sv"
