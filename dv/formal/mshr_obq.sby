[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top hsb_mshr_obq_formal rtl/hsb_mshr_obq.v hsb_mshr_obq_formal.sv
prep -top hsb_mshr_obq_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_mshr_obq.v ../../rtl/hsb_mshr_obq.v
hsb_mshr_obq_formal.sv
