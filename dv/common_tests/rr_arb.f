../../rtl/common/lhn_ffs.sv
../../rtl/common/lhn_fifo.sv
../../rtl/common/lhn_rr_arb.sv
../checkers/lhn_handshake_chk.sv
../checkers/lhn_fifo_chk.sv
../checkers/lhn_rr_arb_chk.sv
../checkers/common_bind.sv
arb_random_test.sv
tb_rr_arb.sv
