[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
prep -top lhj_flush_formal
cutpoint lhj_flush_formal/w:u_dut.aw_pending lhj_flush_formal/w:u_dut.merge lhj_flush_formal/w:u_dut.aw_hold
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_flush.sv
formal/lhj_flush_props.sv
