[options]
insbuf off

[gold]
read_slang -I@GOLD@/rtl @GOLD@/rtl/hsb_sb.v @GOLD@/rtl/hsb_sb_search.v @GOLD@/rtl/hsb_sb_line.v @GOLD@/rtl/hsb_sb_read.v @GOLD@/rtl/hsb_sb_forward.v --top hsb_sb -GSB_ENTRIES=8 -GGROUP_LINES=4 -GLOAD_PORTS=1 -GCOMMIT_WIDTH=1 -GBULK_PORTS=1
prep -top hsb_sb

[gate]
read_slang -I@GATE@/rtl @GATE@/rtl/hsb_sb.v @GATE@/rtl/hsb_sb_search.v @GATE@/rtl/hsb_sb_line.v @GATE@/rtl/hsb_sb_read.v @GATE@/rtl/hsb_sb_forward.v --top hsb_sb -GSB_ENTRIES=8 -GGROUP_LINES=4 -GLOAD_PORTS=1 -GCOMMIT_WIDTH=1 -GBULK_PORTS=1
prep -top hsb_sb

[strategy sat]
use sat
depth 1
