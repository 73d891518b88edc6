[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D COR_QUEUE_DEPTH=64 rtl/cor_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_sifter_queue.sv cor_formal_queue.sv --top cor_formal_queue
prep -top cor_formal_queue

[files]
rtl ../../../rtl
cor_formal_queue.sv
