+incdir+rtl/include
rtl/pkg/large/sn_build_pkg.sv
rtl/pkg/sn_pkg.sv
