// Sequencer item record

`ifndef VMD_SEQ_ITEM_VH
`define VMD_SEQ_ITEM_VH

// Fields, low bit first
`define VMD_SEQ_F_QUEUE 0
`define VMD_SEQ_F_SLOT 1
`define VMD_SEQ_F_BLOCK 3
`define VMD_SEQ_F_BLOCK_PRB 12
`define VMD_SEQ_F_PRBS 21
`define VMD_SEQ_F_SYMBOL 24
`define VMD_SEQ_F_DATA_SYMBOL 28
`define VMD_SEQ_F_GROUP 32
`define VMD_SEQ_F_EST0 44
`define VMD_SEQ_F_EST1 46
`define VMD_SEQ_F_WEIGHT 48
`define VMD_SEQ_F_RELEASE 64
`define VMD_SEQ_F_JOB_LAST 65
`define VMD_SEQ_F_END 66
`define VMD_SEQ_ITEM_W 67

`endif
