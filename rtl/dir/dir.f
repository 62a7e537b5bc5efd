lhn_dir_pkg.sv
lhn_dir_presence.sv
lhn_dir_plru.sv
lhn_dir_ecc.sv
lhn_dir_decide.sv
lhn_dir_bcast.sv
lhn_dir.sv
