rtl/pkg/lhn_layout_cfg_pkg.sv
-f rtl/lhn_rtl.f
