rtl/cor_stokes_pkg.sv
rtl/cor_stokes_pack.sv
rtl/cor_stokes_fifo.sv
rtl/cor_stokes_merge.sv
rtl/cor_stokes.sv
