rtl/cor_ingest.sv
rtl/cor_pfb_hist.sv
rtl/cor_pfb_coef.sv
rtl/cor_pfb_mac.sv
rtl/cor_pfb.sv
