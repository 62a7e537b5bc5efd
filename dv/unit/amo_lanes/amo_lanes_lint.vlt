`verilator_config
// The lanes are linted on their own, before the line cache instantiates them. They use
// only some of the shared package's parameters, which the rest of the block uses.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
