[tasks]
rank
size
epoch
held
live

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
rank: read_slang -I rtl --top hsb_sb_formal -G CHECK=0 -G LINE_BITS=2 -G RANK_LIMIT=1 rtl/hsb_sb_search.v rtl/hsb_sb_line.v rtl/hsb_sb_read.v rtl/hsb_sb_forward.v rtl/hsb_sb.v hsb_sb_formal.sv
size: read_slang -I rtl --top hsb_sb_formal -G CHECK=1 rtl/hsb_sb_search.v rtl/hsb_sb_line.v rtl/hsb_sb_read.v rtl/hsb_sb_forward.v rtl/hsb_sb.v hsb_sb_formal.sv
epoch: read_slang -I rtl --top hsb_sb_formal -G CHECK=2 rtl/hsb_sb_search.v rtl/hsb_sb_line.v rtl/hsb_sb_read.v rtl/hsb_sb_forward.v rtl/hsb_sb.v hsb_sb_formal.sv
held: read_slang -I rtl --top hsb_sb_formal -G CHECK=3 rtl/hsb_sb_search.v rtl/hsb_sb_line.v rtl/hsb_sb_read.v rtl/hsb_sb_forward.v rtl/hsb_sb.v hsb_sb_formal.sv
live: read_slang -I rtl --top hsb_sb_formal -G CHECK=4 rtl/hsb_sb_search.v rtl/hsb_sb_line.v rtl/hsb_sb_read.v rtl/hsb_sb_forward.v rtl/hsb_sb.v hsb_sb_formal.sv
prep -top hsb_sb_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
rtl/hsb_defs.vh ../../rtl/hsb_defs.vh
rtl/hsb_byte_mask.vh ../../rtl/hsb_byte_mask.vh
rtl/hsb_sb_youngest.vh ../../rtl/hsb_sb_youngest.vh
rtl/hsb_sb_search.v ../../rtl/hsb_sb_search.v
rtl/hsb_sb.v ../../rtl/hsb_sb.v
rtl/hsb_sb_line.v ../../rtl/hsb_sb_line.v
rtl/hsb_sb_read.v ../../rtl/hsb_sb_read.v
rtl/hsb_sb_forward.v ../../rtl/hsb_sb_forward.v
hsb_sb_formal.sv
