[tasks]
seq
walk

[options]
mode prove

[engines]
abc pdr

[script]
seq: read_slang -D FORMAL -D COR_MAX_SEGMENTS=8 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_sp.sv rtl/cor_ring_pkg.sv rtl/cor_ring_seq.sv cor_formal_pins_seq.sv --top cor_formal_pins_seq
seq: prep -top cor_formal_pins_seq
walk: read_slang --no-implicit-memories -D FORMAL -D COR_MAX_SEGMENTS=8 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_ring_pkg.sv rtl/cor_ring_walk.sv cor_formal_pins_walk.sv --top cor_formal_pins_walk
walk: prep -top cor_formal_pins_walk

[files]
rtl ../../../rtl
cor_formal_pins_seq.sv
cor_formal_pins_walk.sv
