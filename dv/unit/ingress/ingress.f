../../../rtl/pkg/lhn_pkg.sv
../../../rtl/common/lhn_ffs.sv
../../../rtl/common/lhn_rr_arb.sv
../../../rtl/common/lhn_fifo.sv
../../../rtl/ingress/lhn_ingress_credit.sv
../../../rtl/ingress/lhn_ingress.sv
../../checkers/lhn_handshake_chk.sv
../../checkers/lhn_fifo_chk.sv
../../checkers/lhn_rr_arb_chk.sv
../../checkers/common_bind.sv
../../checkers/lhn_ingress_chk.sv
../../checkers/ingress_bind.sv
tb_ingress.sv
