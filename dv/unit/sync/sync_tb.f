../../../rtl/pkg/lhn_pkg.sv
../../../rtl/sync/lhn_sync_pkg.sv
../../../rtl/sync/lhn_sync_table.sv
../../../rtl/sync/lhn_sync_head.sv
../../../rtl/sync/lhn_sync_lookup.sv
../../../rtl/sync/lhn_sync_wake.sv
../../../rtl/sync/lhn_sync_decide.sv
../../../rtl/sync/lhn_sync.sv
../../checkers/lhn_handshake_chk.sv
../../checkers/sync/lhn_sync_chk.sv
../../checkers/sync/sync_bind.sv
tb_sync.sv
