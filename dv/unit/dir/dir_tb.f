-F ../../../rtl/common/common.f
-F ../../../rtl/dir/dir.f
../../checkers/lhn_dir_chk.sv
../../checkers/dir_bind.sv
dir_ref_pkg.sv
dir_bench_pkg.sv
dir_tb.sv
