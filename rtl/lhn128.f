rtl/pkg/lhn128_cfg_pkg.sv
-f rtl/lhn_rtl.f
