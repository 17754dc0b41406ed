[tasks]
credits
order ordering
order4 ordering
order8 ordering
order8_bmc
order8_control ordering

[options]
credits: mode prove
credits: depth 3
ordering: mode prove
order8_bmc: mode bmc
order8_bmc: depth 30

[engines]
credits: smtbmc yices
ordering: abc pdr
order8_bmc: abc bmc3

[script]
credits: read_slang -D FORMAL -D LHJ_FLUSH_CREDITS --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -G STAGE_DEPTH=2 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order4: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -G STAGE_DEPTH=4 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order8: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -G STAGE_DEPTH=8 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order8_control: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -D LHJ_FLUSH_CONTROL_ONLY -G STAGE_DEPTH=8 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
order8_bmc: read_slang -D FORMAL -D LHJ_FLUSH_ORDER -G STAGE_DEPTH=8 --top lhj_flush_formal lhj_pkg.sv lhj_fifo.sv lhj_flush.sv lhj_flush_props.sv
prep -top lhj_flush_formal
credits: cutpoint lhj_flush_formal/w:u_dut.aw_pending lhj_flush_formal/w:u_dut.merge lhj_flush_formal/w:u_dut.aw_hold
ordering: cutpoint lhj_flush_formal/w:u_dut.id_free_q lhj_flush_formal/w:u_dut.id_free_count_q lhj_flush_formal/w:u_dut.rsp_joins
order8_bmc: cutpoint lhj_flush_formal/w:u_dut.id_free_q lhj_flush_formal/w:u_dut.id_free_count_q lhj_flush_formal/w:u_dut.rsp_joins
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_flush.sv
formal/lhj_flush_props.sv
