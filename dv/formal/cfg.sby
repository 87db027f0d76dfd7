[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top hsb_cfg_formal rtl/hsb_cfg.v hsb_cfg_formal.sv
prep -top hsb_cfg_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_cfg.v ../../rtl/hsb_cfg.v
hsb_cfg_formal.sv
