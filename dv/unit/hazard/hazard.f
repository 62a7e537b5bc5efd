../../../rtl/pkg/lhn_pkg.sv
../../../rtl/common/lhn_ffs.sv
../../../rtl/hazard/lhn_hazard.sv
../../checkers/lhn_hazard_chk.sv
../../checkers/hazard_bind.sv
tb_hazard.sv
