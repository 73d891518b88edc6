[tasks]
ingest

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_ingest.sv cor_formal_frames.sv --top cor_formal_frames
prep -top cor_formal_frames

[files]
rtl ../../../rtl
cor_formal_frames.sv
