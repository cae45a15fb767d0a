rtl/nk_pkg.sv
rtl/nk_top.sv
