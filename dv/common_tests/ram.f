../../rtl/common/lhn_ram_1p.sv
../../rtl/common/lhn_ram_1r1w.sv
ram_test.sv
tb_ram.sv
