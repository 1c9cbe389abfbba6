// Sequencer micro-op classes
`ifndef ISK_SEQ_CLASS_VH
`define ISK_SEQ_CLASS_VH

// Bits of a decoded micro-op
`define ISK_SEQ_D_CTRL 0
`define ISK_SEQ_D_MUL 1
`define ISK_SEQ_D_ALU 2
`define ISK_SEQ_D_AUX 3
`define ISK_SEQ_D_UNIT_LO 4
`define ISK_SEQ_D_WR 9
`define ISK_SEQ_D_RDA 10
`define ISK_SEQ_D_RDB 11
`define ISK_SEQ_D_FW 12
`define ISK_SEQ_D_SCAL 13
`define ISK_SEQ_D_STREAM 14
`define ISK_SEQ_D_PRE 15
`define ISK_SEQ_D_CLD 16
`define ISK_SEQ_D_CST 17
`define ISK_SEQ_D_SECRET 18
`define ISK_SEQ_D_FRD 19
`define ISK_SEQ_D_IDXRD 20
`define ISK_SEQ_D_LONG 21
`define ISK_SEQ_D_LBIND 22
`define ISK_SEQ_D_RDA8 23
`define ISK_SEQ_D_WR8 24
`define ISK_SEQ_D_PART_RD 25
`define ISK_SEQ_D_PART_WR 26
`define ISK_SEQ_D_W 27

// MUL port targets: the lanes for short products, then one per long context
`define ISK_SEQ_MUL_UNITS 9
`define ISK_SEQ_MUL_SHORT 0
`define ISK_SEQ_MUL_LONG_LO 1

`endif
