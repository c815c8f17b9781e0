rtl/im/sn_im_pkg.sv
rtl/im/sn_im_rq.sv
rtl/im/sn_im.sv
