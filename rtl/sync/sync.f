rtl/sync/lhn_sync_pkg.sv
rtl/sync/lhn_sync_table.sv
rtl/sync/lhn_sync_head.sv
rtl/sync/lhn_sync_lookup.sv
rtl/sync/lhn_sync_wake.sv
rtl/sync/lhn_sync_decide.sv
rtl/sync/lhn_sync.sv
