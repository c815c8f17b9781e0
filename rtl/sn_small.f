-f rtl/pkg/small.f
-f rtl/common/common.f
-f rtl/fe/fe.f
-f rtl/im/im.f
-f rtl/ring/ring.f
-f rtl/meas/meas.f
-f rtl/cs/cs.f
-f rtl/sched/sched.f
-f rtl/ctx/ctx.f
-f rtl/lane/lane.f
-f rtl/trk/trk.f
-f rtl/acq/acq.f
-f rtl/reg/reg.f
-f rtl/dma/dma.f
rtl/top/sn_top.sv
