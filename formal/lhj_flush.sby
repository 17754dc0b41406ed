[tasks]
credits
order

[options]
credits: mode prove
credits: depth 3
order: mode prove

[engines]
credits: smtbmc yices
order: abc pdr

[script]
credits: read_slang -D FORMAL -D LHJ_FLUSH_CREDITS --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -G STAGE_DEPTH=2 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
prep -top lhj_flush_formal
credits: cutpoint lhj_flush_formal/w:u_dut.aw_pending lhj_flush_formal/w:u_dut.merge lhj_flush_formal/w:u_dut.aw_hold
order: cutpoint lhj_flush_formal/w:u_dut.id_free_q lhj_flush_formal/w:u_dut.id_free_count_q lhj_flush_formal/w:u_dut.rsp_joins
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_flush.sv
formal/lhj_flush_props.sv
