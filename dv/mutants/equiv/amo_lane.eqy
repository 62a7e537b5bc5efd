# The atomic ALU against its mutated copy. The FP32 min and max lane is merged into the
# word by its low half only, so the name of the full-width lane is left unmatched.
[gold]
read_slang lhn36_cfg_pkg.sv lhn_pkg.sv lhn_sync_pkg.sv lhn_amo_add.sv lhn_amo_int.sv lhn_amo_fminmax.sv lhn_amo_fadd.sv lhn_ffs.sv gold.sv --top lhn_amo_alu
prep -flatten -top lhn_amo_alu
async2sync

[gate]
read_slang lhn36_cfg_pkg.sv lhn_pkg.sv lhn_sync_pkg.sv lhn_amo_add.sv lhn_amo_int.sv lhn_amo_fminmax.sv lhn_amo_fadd.sv lhn_ffs.sv gate.sv --top lhn_amo_alu_mutant
prep -flatten -top lhn_amo_alu_mutant
rename lhn_amo_alu_mutant lhn_amo_alu
async2sync

[match lhn_amo_alu]
gold-nomatch fp_lane_s0
gate-nomatch fp_lane_s0

[strategy simple]
use sat
depth 5
