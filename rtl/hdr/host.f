rtl/hdr/sqb_hdr_curves.sv
rtl/hdr/sqb_hdr_regs.sv
