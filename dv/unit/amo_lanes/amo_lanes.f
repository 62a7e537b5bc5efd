../../../rtl/pkg/lhn_pkg.sv
../../../rtl/amo/lhn_amo_add.sv
../../../rtl/amo/lhn_amo_int.sv
../../../rtl/amo/lhn_amo_fminmax.sv
../../../rtl/amo/lhn_amo_fadd.sv
../../../rtl/amo/lhn_amo_lanes_word.sv
../../../rtl/amo/lhn_amo_lanes_fadd.sv
../../../rtl/amo/lhn_amo_lanes.sv
../../checkers/lhn_amo_lanes_chk.sv
../../checkers/amo_lanes_bind.sv
tb_amo_lanes.sv
