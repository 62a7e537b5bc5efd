../../rtl/common/lhn_secded_pkg.sv
../../rtl/common/lhn_secded_enc.sv
../../rtl/common/lhn_secded_dec.sv
secded_width_test.sv
tb_secded.sv
