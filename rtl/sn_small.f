-f rtl/pkg/small.f
-f rtl/common/common.f
rtl/top/sn_top.sv
