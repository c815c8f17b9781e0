-f rtl/pkg/large.f
-f rtl/common/common.f
rtl/top/sn_top.sv
