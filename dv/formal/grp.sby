[options]
timeout 600
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -I rtl --top hsb_grp_formal rtl/hsb_grp_amo.v rtl/hsb_grp.v hsb_grp_formal.sv
prep -top hsb_grp_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_grp_amo.v ../../rtl/hsb_grp_amo.v
rtl/hsb_grp.v ../../rtl/hsb_grp.v
hsb_grp_formal.sv
