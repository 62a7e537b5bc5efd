[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -f lhn_formal_files.f lhn_tracker_formal.sv --top lhn_tracker_formal
prep -top lhn_tracker_formal
chformal -cover -remove
async2sync

[files]
lhn_formal_files.f build/formal/lhn_formal_files.f
dv/formal/lhn_tracker_formal.sv
