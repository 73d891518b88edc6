[tasks]
ingest prove_mode
ingest_cover cover_mode
hist prove_mode

[options]
prove_mode: mode prove
ingest: depth 4
hist: depth 6
cover_mode: mode cover
cover_mode: depth 70

[engines]
smtbmc bitwuzla

[script]
ingest: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_ingest.sv common/cor_formal_start.sv cor_formal_frames.sv --top cor_formal_frames
ingest_cover: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_ingest.sv common/cor_formal_start.sv cor_formal_frames.sv --top cor_formal_frames
ingest: prep -top cor_formal_frames
ingest_cover: prep -top cor_formal_frames
hist: read_slang -D FORMAL rtl/cor_pkg.sv stub/cor_pfb_hist.sv stub/cor_pfb_coef.sv stub/cor_pfb_mac.sv rtl/cor_pfb.sv common/cor_formal_start.sv cor_formal_hist.sv --top cor_formal_hist
hist: prep -top cor_formal_hist

[files]
rtl ../../../rtl
common ../common
stub
cor_formal_frames.sv
cor_formal_hist.sv
