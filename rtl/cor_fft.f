rtl/cor_fft_pkg.sv
rtl/cor_fft_const_pkg.sv
rtl/cor_fft_cmul.sv
rtl/cor_fft_twgen.sv
rtl/cor_fft_rot8.sv
rtl/cor_fft_track.sv
rtl/cor_fft_sdf.sv
rtl/cor_fft_twstage.sv
rtl/cor_fft_r3.sv
rtl/cor_fft_r4.sv
rtl/cor_fft_reorder.sv
rtl/cor_fft.sv
