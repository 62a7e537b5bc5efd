# A tracker's head gather against its mutated copy, by PDR from reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lhn36_cfg_pkg.sv lhn_pkg.sv lhn_tracker_pkg.sv gold.sv gate.sv lhn_tracker_gather_miter.sv --top lhn_tracker_gather_miter
prep -top lhn_tracker_gather_miter
async2sync

[files]
lhn36_cfg_pkg.sv
lhn_pkg.sv
lhn_tracker_pkg.sv
gold.sv
gate.sv
lhn_tracker_gather_miter.sv
