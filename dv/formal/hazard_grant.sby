[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -f lhn_hazard_formal_files.f lhn_hazard_grant_order.sv lhn_hazard_grant_formal.sv --top lhn_hazard_grant_formal
prep -top lhn_hazard_grant_formal
async2sync

[files]
lhn_hazard_formal_files.f build/formal/lhn_hazard_formal_files.f
dv/checkers/lhn_hazard_grant_order.sv
dv/formal/lhn_hazard_grant_formal.sv
