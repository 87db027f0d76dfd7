[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top hsb_sq_formal rtl/hsb_sq.v hsb_sq_formal.sv
prep -top hsb_sq_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_sq.v ../../rtl/hsb_sq.v
hsb_sq_formal.sv
