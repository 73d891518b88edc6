[tasks]
seq prove_mode seq_unit
walk prove_mode walk_unit
seq_cover cover_mode seq_unit
walk_cover cover_mode walk_unit

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 8

[engines]
prove_mode: abc pdr
cover_mode: smtbmc bitwuzla

[script]
seq_unit: read_slang -D FORMAL -D COR_MAX_SEGMENTS=8 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_sp.sv rtl/cor_ring_pkg.sv rtl/cor_ring_seq.sv common/cor_formal_start.sv cor_formal_pins_seq.sv --top cor_formal_pins_seq
seq_unit: prep -top cor_formal_pins_seq
walk_unit: read_slang --no-implicit-memories -D FORMAL -D COR_MAX_SEGMENTS=8 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_ring_pkg.sv rtl/cor_ring_walk.sv common/cor_formal_start.sv cor_formal_pins_walk.sv --top cor_formal_pins_walk
walk_unit: prep -top cor_formal_pins_walk

[files]
rtl ../../../rtl
common ../common
cor_formal_pins_seq.sv
cor_formal_pins_walk.sv
