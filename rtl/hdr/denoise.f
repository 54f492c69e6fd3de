rtl/hdr/sqb_hdr_denoise.sv
