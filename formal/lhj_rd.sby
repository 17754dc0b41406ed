[tasks]
ownership
counts

[options]
ownership: mode prove
ownership: depth 2
counts: mode bmc
counts: depth 16

[engines]
ownership: smtbmc bitwuzla
counts: smtbmc yices

[script]
ownership: read_slang -D FORMAL -D LHJ_RD_OWNERSHIP --top lhj_rd_formal lhj_pkg.sv lhj_ram_1r1w.sv lhj_fifo.sv lhj_rd_rotate.sv lhj_rd_walk.sv lhj_rd.sv lhj_rd_props.sv
counts: read_slang -D FORMAL -D LHJ_RD_COUNTS=1 --top lhj_rd_formal lhj_pkg.sv lhj_ram_1r1w.sv lhj_fifo.sv lhj_rd_rotate.sv lhj_rd_walk.sv lhj_rd.sv lhj_rd_props.sv
prep -top lhj_rd_formal
cutpoint lhj_rd_formal/w:u_dut.rob_rdata
ownership: cutpoint lhj_rd_formal/w:u_dut.reads_left_q lhj_rd_formal/w:u_dut.items_left_q lhj_rd_formal/w:u_dut.credit_q lhj_rd_formal/w:u_dut.first_item_q
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_ram_1r1w.sv
rtl/common/lhj_fifo.sv
rtl/units/lhj_rd_rotate.sv
rtl/units/lhj_rd_walk.sv
rtl/units/lhj_rd.sv
formal/lhj_rd_props.sv
