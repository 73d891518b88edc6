rtl/cor_pkg.sv
rtl/cor_regs_pkg.sv
dv/tb/cor_cover_inst.sv
dv/tb/cor_cover_global.sv
dv/tb/cor_cover_axil.sv
dv/tb/cor_cover_ingest.sv
dv/tb/cor_cover_pfb.sv
dv/tb/cor_cover_fft.sv
dv/tb/cor_cover_requant.sv
dv/tb/cor_cover_ring.sv
dv/tb/cor_cover_dump.sv
dv/tb/cor_cover_mem.sv
dv/tb/cor_cover_queue.sv
dv/tb/cor_cover_sifter.sv
dv/tb/cor_cover_bind.sv
