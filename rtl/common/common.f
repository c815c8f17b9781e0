rtl/common/sn_ram_sp.sv
rtl/common/sn_sync2.sv
rtl/common/sn_rst_sync.sv
