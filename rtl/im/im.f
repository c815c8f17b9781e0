rtl/im/sn_im_pkg.sv
rtl/im/sn_im_sine_pkg.sv
rtl/im/sn_im_blank.sv
rtl/im/sn_im_notch.sv
rtl/im/sn_im_rq.sv
rtl/im/sn_im.sv
