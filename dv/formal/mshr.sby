[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top hsb_mshr_formal --blackboxed-module hsb_mshr_obq --blackboxed-module hsb_mshr_ret rtl/hsb_mshr.v rtl/hsb_mshr_alloc.v rtl/hsb_mshr_arb.v rtl/hsb_mshr_entries.v rtl/hsb_mshr_obq.v rtl/hsb_mshr_ret.v rtl/hsb_mshr_wb.v hsb_mshr_formal.sv
prep -top hsb_mshr_formal
cutpoint -blackbox
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh hsb_mshr_defs.vh
rtl/hsb_defs_base.vh ../../rtl/hsb_defs.vh
rtl/hsb_mshr.v ../../rtl/hsb_mshr.v
rtl/hsb_mshr_alloc.v ../../rtl/hsb_mshr_alloc.v
rtl/hsb_mshr_arb.v ../../rtl/hsb_mshr_arb.v
rtl/hsb_mshr_entries.v ../../rtl/hsb_mshr_entries.v
rtl/hsb_mshr_obq.v ../../rtl/hsb_mshr_obq.v
rtl/hsb_mshr_ret.v ../../rtl/hsb_mshr_ret.v
rtl/hsb_mshr_wb.v ../../rtl/hsb_mshr_wb.v
hsb_mshr_formal.sv
