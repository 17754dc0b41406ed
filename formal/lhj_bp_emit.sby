[tasks]
contexts
counts
reach

[options]
contexts: mode prove
counts: mode bmc
counts: depth 12
reach: mode cover
reach: depth 12

[engines]
contexts: abc pdr
counts: abc bmc3
reach: smtbmc yices

[script]
contexts: read_slang -D FORMAL --top lhj_bp_emit_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_bp_emit_pack.sv lhj_bp_emit.sv lhj_bp_emit_props.sv
counts: read_slang -D FORMAL -D EMIT_COUNTS --top lhj_bp_emit_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_bp_emit_pack.sv lhj_bp_emit.sv lhj_bp_emit_props.sv
reach: read_slang -D FORMAL -D EMIT_COUNTS --top lhj_bp_emit_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_bp_emit_pack.sv lhj_bp_emit.sv lhj_bp_emit_props.sv
prep -top lhj_bp_emit_formal
setundef -undriven -anyseq
setundef -zero -init
opt -fast
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_bp_emit_pack.sv
rtl/units/lhj_bp_emit.sv
formal/lhj_bp_emit_props.sv
