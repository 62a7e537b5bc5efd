[options]
mode prove
timeout 1800
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -f lhn_hazard_formal_files.f lhn_hazard_formal.sv --top lhn_hazard_formal
prep -top lhn_hazard_formal
async2sync

[files]
lhn_hazard_formal_files.f build/formal/lhn_hazard_formal_files.f
dv/formal/lhn_hazard_formal.sv
