dv/mutants/lhn_mutant_pkg.sv
-f rtl/lhn36.f
dv/mutants/lhn_mutant_select.sv
