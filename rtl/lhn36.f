rtl/pkg/lhn36_cfg_pkg.sv
-f rtl/lhn_rtl.f
