rtl/cor_boxcar_pkg.sv
rtl/cor_boxcar_snr.sv
rtl/cor_boxcar_core_stats.sv
rtl/cor_boxcar_hist.sv
rtl/cor_boxcar_seq.sv
rtl/cor_boxcar_core.sv
rtl/cor_boxcar_fetch.sv
rtl/cor_boxcar_writer.sv
rtl/cor_boxcar.sv
rtl/cor_sifter_pkg.sv
rtl/cor_sifter_queue.sv
rtl/cor_sifter_match.sv
rtl/cor_sifter.sv
