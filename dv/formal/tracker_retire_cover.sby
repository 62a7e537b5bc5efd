[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -f lhn_formal_files.f lhn_tracker_formal.sv --top lhn_tracker_formal
prep -top lhn_tracker_formal
async2sync

[files]
lhn_formal_files.f build/formal/lhn_formal_files.f
dv/formal/lhn_tracker_formal.sv
