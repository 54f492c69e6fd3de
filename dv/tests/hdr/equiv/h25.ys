# Denoise mutant against the design, by Yosys equivalence passes

# Read the design as gold
read_slang --top sqb_hdr_denoise_equiv sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_curve_if.sv sqb_hdr_win_if.sv sqb_hdr_out_if.sv sqb_hdr_denoise.sv sqb_hdr_denoise_equiv.sv
prep -top sqb_hdr_denoise_equiv -flatten
memory
rename sqb_hdr_denoise_equiv gold
design -stash gold

# Read the mutant as gate
read_slang --top sqb_hdr_denoise_equiv sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_curve_if.sv sqb_hdr_win_if.sv sqb_hdr_out_if.sv sqb_hdr_denoise_gate.sv sqb_hdr_denoise_equiv.sv
prep -top sqb_hdr_denoise_equiv -flatten
memory
rename sqb_hdr_denoise_equiv gate
design -stash gate

# Pair the nets by name and prove every pair
# This is the method of the .eqy setup (matched nets as cut points, one step of induction) in one
# process. The flow starts a process for each of its 3,316 partitions and takes minutes.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
