[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I rtl --top hsb_snp_formal rtl/hsb_snp.v hsb_snp_formal.sv
prep -top hsb_snp_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_snp.v ../../rtl/hsb_snp.v
hsb_snp_formal.sv
