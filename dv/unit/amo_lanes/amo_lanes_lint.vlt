`verilator_config
// The lanes are linted on their own, before the line cache instantiates them. They use
// only some of the shared package's parameters, which the rest of the block uses.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Once the FP32 adders of the lanes are inlined, Verilator compares the loop index of
// the leading-one finder with the adder's own loop index of the same name, although
// the two live in separate modules.
lint_off -rule VARHIDDEN -file "*rtl/common/lhn_ffs.sv"
