rtl/meas/sn_meas_index.sv
rtl/meas/sn_meas_epoch.sv
rtl/meas/sn_meas_pps.sv
rtl/meas/sn_meas_mark.sv
rtl/meas/sn_meas.sv
