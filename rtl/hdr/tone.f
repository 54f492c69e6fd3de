rtl/hdr/sqb_hdr_tone.sv
