`ifndef HSB_DEFS_VH
`define HSB_DEFS_VH

// line address, line data and data beat widths
`define HSB_LINE_ADDR_BITS 42
`define HSB_LINE_DATA_BITS 512
`define HSB_BEAT_BITS      256

// sq entry kinds
`define HSB_KIND_STORE 2'd0
`define HSB_KIND_FENCE 2'd1
`define HSB_KIND_AMO   2'd2

// amo operations
`define HSB_AMO_SWAP 4'd0
`define HSB_AMO_ADD  4'd1
`define HSB_AMO_AND  4'd2
`define HSB_AMO_OR   4'd3
`define HSB_AMO_XOR  4'd4
`define HSB_AMO_MIN  4'd5
`define HSB_AMO_MAX  4'd6
`define HSB_AMO_MINU 4'd7
`define HSB_AMO_MAXU 4'd8

// load replay reasons
`define HSB_LD_OK           3'd0
`define HSB_LD_PARTIAL      3'd1
`define HSB_LD_DATA_PENDING 3'd2
`define HSB_LD_ADDR_UNKNOWN 3'd3
`define HSB_LD_AMO_PENDING  3'd4
`define HSB_LD_BANK         3'd5
`define HSB_LD_NO_MSHR      3'd6
`define HSB_LD_RETRY        3'd7

// coalescing modes
`define HSB_MODE_NONE     2'd0
`define HSB_MODE_YOUNGEST 2'd1
`define HSB_MODE_GROUPS   2'd2

// l2 request opcodes
`define HSB_REQ_READ_SHARED  3'd0
`define HSB_REQ_READ_UNIQUE  3'd1
`define HSB_REQ_UPGRADE      3'd2
`define HSB_REQ_READ_UNIQUE_PREFETCH 3'd3
`define HSB_REQ_WRITE_BACK   3'd4

// l2 dataless responses
`define HSB_RSP_GRANT_UPGRADE 2'd0
`define HSB_RSP_NACK          2'd1
`define HSB_RSP_WB_GO         2'd2

// granted states on the inbound data channel
`define HSB_GRANT_S 1'b0
`define HSB_GRANT_E 1'b1

// snoop opcodes
`define HSB_SNP_SHARED          2'd0
`define HSB_SNP_UNIQUE          2'd1
`define HSB_SNP_UNIQUE_PREFETCH 2'd2

// snoop response channel opcodes
`define HSB_SRSP_RESP      2'd0
`define HSB_SRSP_RESP_DATA 2'd1
`define HSB_SRSP_NACK      2'd2
`define HSB_SRSP_COMP_ACK  2'd3

// final line state in a snoop response
`define HSB_FINAL_I 1'b0
`define HSB_FINAL_S 1'b1

// outbound data kinds
`define HSB_WDAT_SNOOP      1'b0
`define HSB_WDAT_WRITE_BACK 1'b1

// mesi states in the l1 state flops
`define HSB_ST_I 2'd0
`define HSB_ST_S 2'd1
`define HSB_ST_E 2'd2
`define HSB_ST_M 2'd3

// maintenance pipeline requests from hsb_grp
`define HSB_GOP_PROBE 2'd0
`define HSB_GOP_LOCK  2'd1

// maintenance pipeline results to hsb_grp
`define HSB_GRES_OWNED     3'd0
`define HSB_GRES_NOT_OWNED 3'd1
`define HSB_GRES_LOCKED    3'd2
`define HSB_GRES_FAIL_S    3'd3
`define HSB_GRES_FAIL_I    3'd4
`define HSB_GRES_SQUASHED  3'd5
`define HSB_GRES_INSTALLED 3'd6

// snoop outcomes from the maintenance pipeline
`define HSB_SACT_RESP      2'd0
`define HSB_SACT_RESP_DATA 2'd1
`define HSB_SACT_NACK      2'd2
`define HSB_SACT_PARK      2'd3

// read data destinations at the end of the maintenance pipeline
`define HSB_RDST_SNOOP  2'd0
`define HSB_RDST_VICTIM 2'd1
`define HSB_RDST_MERGE  2'd2

// sb head item kinds
`define HSB_ITEM_GROUP 2'd0
`define HSB_ITEM_FENCE 2'd1
`define HSB_ITEM_AMO   2'd2

// apb register offsets
`define HSB_REG_ID          12'h000
`define HSB_REG_BUILD       12'h004
`define HSB_REG_MODE        12'h008
`define HSB_REG_DRAIN_TIMER 12'h00C
`define HSB_REG_WATERMARK   12'h010
`define HSB_REG_WAY_ENABLE  12'h014
`define HSB_REG_RANK_CAP    12'h018
`define HSB_REG_CONTROL     12'h01C
`define HSB_REG_STATUS      12'h020
`define HSB_REG_EPOCH       12'h024
`define HSB_REG_CNT_COMMIT  12'h040
`define HSB_REG_CNT_MERGE   12'h044
`define HSB_REG_CNT_WRITE   12'h048
`define HSB_REG_CNT_GROUP   12'h04C
`define HSB_REG_CNT_LOCK    12'h050
`define HSB_REG_CNT_PARK    12'h054
`define HSB_REG_CNT_NACK    12'h058

`define HSB_ID_VALUE 32'h4853_0100

`endif
