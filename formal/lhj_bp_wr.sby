[tasks]
slots4 checks
reach

[options]
checks: mode bmc
checks: depth 18
reach: mode cover
reach: depth 20

[engines]
checks: abc bmc3
reach: smtbmc yices

[script]
slots4: read_slang -D FORMAL -G SLOT_COUNT=4 --top lhj_bp_wr_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_ram_1r1w.sv lhj_bp_wr_stream.sv lhj_bp_wr.sv lhj_bp_wr_props.sv
reach: read_slang -D FORMAL -G SLOT_COUNT=4 --top lhj_bp_wr_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_ram_1r1w.sv lhj_bp_wr_stream.sv lhj_bp_wr.sv lhj_bp_wr_props.sv
prep -top lhj_bp_wr_formal
cutpoint lhj_bp_wr_formal/w:u_dut.stage_rdata
setundef -undriven -anyseq
setundef -zero -init
opt -fast
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/common/lhj_ram_1r1w.sv
rtl/units/lhj_bp_wr_stream.sv
rtl/units/lhj_bp_wr.sv
formal/lhj_bp_wr_props.sv
