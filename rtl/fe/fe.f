rtl/fe/sn_fe_pkg.sv
rtl/fe/sn_fe_ingress.sv
rtl/fe/sn_fe_hist.sv
rtl/fe/sn_fe_agc.sv
rtl/fe/sn_fe_band.sv
rtl/fe/sn_fe.sv
