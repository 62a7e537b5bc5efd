dv/formal/lhn_hazard_formal_cfg_pkg.sv
-f rtl/lhn_rtl.f
