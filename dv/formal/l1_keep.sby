[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top hsb_l1_formal rtl/hsb_l1_walk.v rtl/hsb_l1_pipe.v rtl/hsb_l1_state.v rtl/hsb_l1_repl.v rtl/hsb_l1_guard.v hsb_l1_formal.sv hsb_l1_keep_formal.sv
prep -top hsb_l1_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_l1_walk.v ../../rtl/hsb_l1_walk.v
rtl/hsb_l1_pipe.v ../../rtl/hsb_l1_pipe.v
rtl/hsb_l1_state.v ../../rtl/hsb_l1_state.v
rtl/hsb_l1_repl.v ../../rtl/hsb_l1_repl.v
rtl/hsb_l1_guard.v ../../rtl/hsb_l1_guard.v
hsb_l1_formal.sv
hsb_l1_keep_formal.sv
