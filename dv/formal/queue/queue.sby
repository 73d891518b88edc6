[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
prove_mode: depth 4
cover_mode: mode cover
cover_mode: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D COR_QUEUE_DEPTH=64 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_sifter_queue.sv common/cor_formal_start.sv cor_formal_queue.sv --top cor_formal_queue
prep -top cor_formal_queue

[files]
rtl ../../../rtl
common ../common
cor_formal_queue.sv
