[options]
mode prove
timeout 1800
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -f lhn_formal_files.f lhn_dir_formal.sv --top lhn_dir_formal
prep -top lhn_dir_formal
async2sync

[files]
lhn_formal_files.f build/formal/lhn_formal_files.f
dv/formal/lhn_dir_formal.sv
