`verilator_config

// The package holds the constants of every build; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/common/sqb_pkg.sv"

// Interfaces carry every signal of a boundary; a unit reads only the ones it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sqb_*_if.sv"

// Layout helpers take whole records and address words and use only some of their bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sqb_pkg.sv"

// The abort request keeps the name of its register field; no C++ code refers to it
lint_off -rule SYMRSVDWORD -file "*rtl/common/sqb_ctrl_if.sv" -match "*abort*"

// A macro can be wider than the array it holds; its spare columns are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sqb_ram_1p.sv" -match "*macro_out*"

// A register file column can be wider than the array it holds; its spare bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sqb_ram_2p.sv" -match "*macro_out*"

// The HDR package holds the constants of both builds and every unit; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/hdr/sqb_hdr_pkg.sv"

// HDR interfaces carry every signal of a boundary; a unit reads only the ones it needs, and a
// unit linted alone leaves its interface inputs undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/hdr/sqb_hdr_*_if.sv"

// The abort request and the reference pixel keep the names of their register field and of the
// specification; no C++ code refers to them
lint_off -rule SYMRSVDWORD -file "*rtl/hdr/sqb_hdr_ctl_if.sv" -match "*abort*"
lint_off -rule SYMRSVDWORD -file "*rtl/hdr/sqb_hdr_*.sv" -match "*reference*"

// The interpolation and merge sums keep only their integer part; the fraction and the sign bits
// above the result are dropped on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_interp.sv" -match "*'sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_merge_stage.sv" -match "*'sum'*"

// The window's latency is read by its bound checker
lint_off -rule UNUSEDPARAM -file "*rtl/hdr/sqb_hdr_window.sv" -match "*LATENCY*"

// Rounding shifts drop the low bits of a sum, and the high bits are zero by range
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*inv_num*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*sigma_num*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*p6_motion_product*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*alpha_num*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*filter_rounded*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_denoise.sv" -match "*p13_blend_sum*"

// Every HDR transfer uses one ID and responses return in order, so response IDs are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdr/sqb_hdr_top.sv" -match "*m_axi_?id*"

// The encoder package holds the constants of both builds and every unit; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/enc/sqb_enc_pkg.sv"

// Encoder interfaces carry every signal of a boundary; a unit reads only the ones it needs, and a
// unit linted alone leaves its interface inputs undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/sqb_enc_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/enc/sqb_enc_*_if.sv"

// The abort request keeps the name of its register field; no C++ code refers to it
lint_off -rule SYMRSVDWORD -file "*rtl/enc/sqb_enc_ctl_if.sv" -match "*abort*"

// The code table package holds the tables of the entropy coder and the stream writer; each uses
// a subset
lint_off -rule UNUSEDPARAM -file "*rtl/enc/sqb_enc_vlc_pkg.sv"
