rtl/lane/sn_lane_pkg.sv
rtl/lane/sn_lane_mul.sv
rtl/lane/sn_lane_restore.sv
rtl/lane/sn_lane_fetch.sv
rtl/lane/sn_lane_nco.sv
rtl/lane/sn_lane_mask.sv
rtl/lane/sn_lane_replica.sv
rtl/lane/sn_lane_corr.sv
rtl/lane/sn_lane_retire.sv
rtl/lane/sn_lane.sv
