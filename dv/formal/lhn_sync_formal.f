dv/formal/lhn_hazard_formal_cfg_pkg.sv
rtl/pkg/lhn_pkg.sv
-f rtl/sync/sync.f
