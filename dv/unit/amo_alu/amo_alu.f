../../../rtl/pkg/lhn_pkg.sv
../../../rtl/sync/lhn_sync_pkg.sv
../../../rtl/common/lhn_ffs.sv
../../../rtl/amo/lhn_amo_add.sv
../../../rtl/amo/lhn_amo_int.sv
../../../rtl/amo/lhn_amo_fminmax.sv
../../../rtl/amo/lhn_amo_fadd.sv
../../../rtl/amo/lhn_amo_alu.sv
../../checkers/lhn_amo_alu_chk.sv
../../checkers/amo_alu_bind.sv
tb_amo_alu.sv
