lhn_secded_pkg.sv
lhn_secded_enc.sv
lhn_secded_dec.sv
lhn_ffs.sv
lhn_rr_arb.sv
lhn_fifo.sv
lhn_ram_1p.sv
lhn_ram_1r1w.sv
lhn_reset_sync.sv
