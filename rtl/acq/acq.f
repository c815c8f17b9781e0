rtl/acq/sn_acq_pkg.sv
rtl/acq/sn_acq_twiddle_rom.sv
rtl/acq/sn_acq_fft_delay.sv
rtl/acq/sn_acq_fft_stage.sv
rtl/acq/sn_acq_fft_rotate.sv
rtl/acq/sn_acq_fft.sv
