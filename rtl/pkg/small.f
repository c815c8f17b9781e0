+incdir+rtl/include
rtl/pkg/small/sn_build_pkg.sv
rtl/pkg/sn_pkg.sv
