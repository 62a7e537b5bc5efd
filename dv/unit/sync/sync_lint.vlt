`verilator_config
// The sync unit is linted on its own, before it joins the builds. It uses only some
// of the shared packages' parameters, which the rest of the block uses.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
