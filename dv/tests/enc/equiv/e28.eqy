# The DC sum is 13 bits wide and 128 fits in the narrower cast, so both copies give the same
# block. The flow pairs the output registers by name and proves the prediction cone with SAT.
[gold]
read_slang --top sqb_enc_intra_i4 sqb_enc_pkg.sv sqb_enc_intra_i4.sv
prep -top sqb_enc_intra_i4 -flatten

[gate]
read_slang --top sqb_enc_intra_i4 sqb_enc_pkg.sv sqb_enc_intra_i4_gate.sv
prep -top sqb_enc_intra_i4 -flatten

[strategy sat]
use sat
depth 1
