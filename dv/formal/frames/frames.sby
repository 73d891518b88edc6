[tasks]
ingest prove_mode
ingest_cover cover_mode

[options]
prove_mode: mode prove
prove_mode: depth 4
cover_mode: mode cover
cover_mode: depth 70

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_ingest.sv cor_formal_frames.sv --top cor_formal_frames
prep -top cor_formal_frames

[files]
rtl ../../../rtl
cor_formal_frames.sv
