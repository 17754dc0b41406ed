[tasks]
contiguous proofs
paged proofs
differs

[options]
proofs: mode prove
differs: mode cover
differs: depth 8

[engines]
proofs: abc pdr
differs: smtbmc yices

[script]
contiguous: read_slang -D FORMAL --top lhj_ctrl_seq_formal lhj_pkg.sv lhj_ctrl_seq.sv lhj_ctrl_seq_props.sv
differs: read_slang -D FORMAL --top lhj_ctrl_seq_formal lhj_pkg.sv lhj_ctrl_seq.sv lhj_ctrl_seq_props.sv
paged: read_slang -D FORMAL -G BUILD=lhj_pkg::BUILD_PAGED --top lhj_ctrl_seq_formal lhj_pkg.sv lhj_ctrl_seq.sv lhj_ctrl_seq_props.sv
prep -top lhj_ctrl_seq_formal
cutpoint lhj_ctrl_seq_formal/w:u_dut.range_bad
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/units/lhj_ctrl_seq.sv
formal/lhj_ctrl_seq_props.sv
