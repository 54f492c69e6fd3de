# A miter of the two copies does not close in reasonable time, because the solver must pair every
# multiplier of one copy with the other. The flow pairs the registers by name and proves the clamp
# on its own.
[gold]
read_slang --top sqb_hdr_denoise_equiv sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_curve_if.sv sqb_hdr_win_if.sv sqb_hdr_out_if.sv sqb_hdr_denoise.sv sqb_hdr_denoise_equiv.sv
prep -top sqb_hdr_denoise_equiv -flatten

[gate]
read_slang --top sqb_hdr_denoise_equiv sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_curve_if.sv sqb_hdr_win_if.sv sqb_hdr_out_if.sv sqb_hdr_denoise_gate.sv sqb_hdr_denoise_equiv.sv
prep -top sqb_hdr_denoise_equiv -flatten

[strategy sat]
use sat
depth 1
