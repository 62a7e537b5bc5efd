# A lane word of the reduction lanes against its mutated copy, for every op code
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lhn36_cfg_pkg.sv lhn_pkg.sv lhn_amo_add.sv lhn_amo_int.sv lhn_amo_fminmax.sv gold.sv gate.sv lhn_amo_lanes_word_miter.sv --top lhn_amo_lanes_word_miter
prep -flatten -top lhn_amo_lanes_word_miter

[files]
lhn36_cfg_pkg.sv
lhn_pkg.sv
lhn_amo_add.sv
lhn_amo_int.sv
lhn_amo_fminmax.sv
gold.sv
gate.sv
lhn_amo_lanes_word_miter.sv
