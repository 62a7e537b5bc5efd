../../rtl/common/lhn_ffs.sv
ffs_test.sv
tb_ffs.sv
