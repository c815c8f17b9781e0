rtl/ring/sn_ring_pack.sv
rtl/ring/sn_ring.sv
