[tasks]
control
data
bound
reach

[options]
control: mode bmc
control: depth 16
data: mode bmc
data: depth 11
bound: mode prove
reach: mode cover
reach: depth 16

[engines]
control: abc bmc3
data: abc bmc3
bound: abc pdr
reach: smtbmc yices

[script]
data: read_slang -D FORMAL -D DATA_CHECKS -I . --top rd_engine_formal vmd_fifo.v vmd_rd_splitter.v vmd_rd_realign.v vmd_rd_engine.v rd_engine_formal.sv
reach: read_slang -D FORMAL -D DATA_CHECKS -I . --top rd_engine_formal vmd_fifo.v vmd_rd_splitter.v vmd_rd_realign.v vmd_rd_engine.v rd_engine_formal.sv
control: read_slang -D FORMAL -I . --top rd_engine_formal vmd_fifo.v vmd_rd_splitter.v vmd_rd_realign.v vmd_rd_engine.v rd_engine_formal.sv
bound: read_slang -D FORMAL -D BOUND_ONLY -I . --top rd_engine_formal vmd_fifo.v vmd_rd_splitter.v vmd_rd_realign.v vmd_rd_engine.v rd_engine_formal.sv
prep -top rd_engine_formal
techmap t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl/vmd_defs.vh
rtl/vmd_fifo.v
rtl/vmd_rd_splitter.v
rtl/vmd_rd_realign.v
rtl/vmd_rd_engine.v
dv/formal/rd_engine/rd_engine_formal.sv
