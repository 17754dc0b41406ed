[tasks]
contiguous
paged

[options]
mode prove

[engines]
abc pdr

[script]
contiguous: read_slang -D FORMAL --top lhj_ctrl_seq_formal lhj_pkg.sv lhj_ctrl_seq.sv lhj_ctrl_seq_props.sv
paged: read_slang -D FORMAL -G BUILD=lhj_pkg::BUILD_PAGED --top lhj_ctrl_seq_formal lhj_pkg.sv lhj_ctrl_seq.sv lhj_ctrl_seq_props.sv
prep -top lhj_ctrl_seq_formal
cutpoint lhj_ctrl_seq_formal/w:u_dut.range_bad
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/units/lhj_ctrl_seq.sv
formal/lhj_ctrl_seq_props.sv
