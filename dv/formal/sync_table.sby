[options]
mode prove
timeout 1800
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -f lhn_sync_formal_files.f lhn_sync_formal.sv --top lhn_sync_formal
prep -top lhn_sync_formal
chformal -cover -remove
async2sync

[files]
lhn_sync_formal_files.f build/formal/lhn_sync_formal_files.f
dv/formal/lhn_sync_formal.sv
