[tasks]
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G DEPTH=2 --top lhj_fifo_formal lhj_fifo.sv lhj_fifo_props.sv
depth3: read_slang -D FORMAL -G DEPTH=3 --top lhj_fifo_formal lhj_fifo.sv lhj_fifo_props.sv
depth4: read_slang -D FORMAL -G DEPTH=4 --top lhj_fifo_formal lhj_fifo.sv lhj_fifo_props.sv
prep -top lhj_fifo_formal

[files]
rtl/common/lhj_fifo.sv
rtl/common/lhj_assert.svh
formal/lhj_fifo_props.sv
