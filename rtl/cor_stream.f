rtl/cor_ring_pkg.sv
rtl/cor_mem_fifo.sv
rtl/cor_requant.sv
rtl/cor_ring_pick.sv
rtl/cor_ring_reserve.sv
rtl/cor_ring_landing.sv
rtl/cor_ring_seq.sv
rtl/cor_ring_trig.sv
rtl/cor_ring_walk.sv
rtl/cor_ring_sched.sv
rtl/cor_ring_dump_out.sv
rtl/cor_ring_dump.sv
rtl/cor_ring_buffer.sv
rtl/cor_ring_writer.sv
rtl/cor_ring.sv
rtl/cor_mem_port.sv
rtl/cor_mem.sv
