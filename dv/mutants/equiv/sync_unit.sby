# The sync unit at two entries and two lookup slots against its mutated copy, by PDR from reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lhn_hazard_link_cfg_pkg.sv lhn_pkg.sv lhn_sync_pkg.sv lhn_sync_table.sv lhn_sync_head.sv lhn_sync_lookup.sv lhn_sync_wake.sv lhn_sync_decide.sv lhn_ffs.sv gold.sv gate.sv lhn_sync_miter.sv --top lhn_sync_miter
prep -flatten -top lhn_sync_miter
async2sync

[files]
lhn_hazard_link_cfg_pkg.sv
lhn_pkg.sv
lhn_sync_pkg.sv
lhn_sync_table.sv
lhn_sync_head.sv
lhn_sync_lookup.sv
lhn_sync_wake.sv
lhn_sync_decide.sv
lhn_ffs.sv
gold.sv
gate.sv
lhn_sync_miter.sv
