dv/tb/cor_cover.vlt
rtl/cor_pkg.sv
rtl/cor_regs_pkg.sv
rtl/cor_tree_pkg.sv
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
dv/tb/cor_cover_trig.sv
dv/tb/cor_cover_overrun.sv
dv/tb/cor_cover_sched.sv
dv/tb/cor_cover_accum.sv
dv/tb/cor_cover_fetch.sv
dv/tb/cor_cover_dedisp.sv
dv/tb/cor_cover_record.sv
dv/tb/cor_cover_writeback.sv
dv/tb/cor_cover_walk.sv
dv/tb/cor_cover_seq.sv
dv/tb/cor_cover_tree_plan.sv
dv/tb/cor_cover_tree_issue.sv
dv/tb/cor_cover_tree_add.sv
dv/tb/cor_cover_bind.sv
dv/tb/cor_cover_bind_search.sv
dv/tb/cor_cover_bind_tree.sv
