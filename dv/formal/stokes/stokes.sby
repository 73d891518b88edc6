[tasks]
bmc bmc_mode
cover cover_mode

[options]
bmc_mode: mode bmc
bmc_mode: depth 16
cover_mode: mode cover
cover_mode: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_stokes_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_stokes_fifo.sv rtl/cor_stokes_merge.sv common/cor_formal_start.sv cor_formal_stokes.sv --top cor_formal_stokes
prep -top cor_formal_stokes

[files]
rtl ../../../rtl
common ../common
cor_formal_stokes.sv
