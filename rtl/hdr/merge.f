rtl/hdr/sqb_hdr_interp.sv
rtl/hdr/sqb_hdr_merge_stage.sv
rtl/hdr/sqb_hdr_merge.sv
