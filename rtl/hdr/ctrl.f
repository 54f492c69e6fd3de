rtl/hdr/sqb_hdr_ctrl.sv
