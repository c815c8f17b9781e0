rtl/cs/sn_cs_pkg.sv
