[gold]
read_slang -I@GOLD@/rtl @GOLD@/rtl/hsb_cfg.v --top hsb_cfg
prep -top hsb_cfg

[gate]
read_slang -I@GATE@/rtl @GATE@/rtl/hsb_cfg.v --top hsb_cfg
prep -top hsb_cfg

[strategy sat]
use sat
depth 1
