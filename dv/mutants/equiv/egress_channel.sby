# A single-beat egress channel against its mutated copy, by PDR from reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lhn_ffs.sv lhn_rr_arb.sv gold.sv gate.sv lhn_egress_channel_miter.sv --top lhn_egress_channel_miter
prep -top lhn_egress_channel_miter
async2sync

[files]
lhn_ffs.sv
lhn_rr_arb.sv
gold.sv
gate.sv
lhn_egress_channel_miter.sv
