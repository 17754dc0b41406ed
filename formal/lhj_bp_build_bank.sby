[tasks]
depth4 checks
depth8 checks
reach

[options]
checks: mode bmc
depth4: depth 20
depth8: depth 14
reach: mode cover
reach: depth 12

[engines]
checks: abc bmc3
reach: smtbmc yices

[script]
depth4: read_slang -D FORMAL -G QUEUE_DEPTH=4 --top lhj_bp_build_bank_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_mwq.sv lhj_bp_build_pkg.sv lhj_bp_build_bank.sv lhj_bp_build_bank_props.sv
reach: read_slang -D FORMAL -G QUEUE_DEPTH=4 --top lhj_bp_build_bank_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_mwq.sv lhj_bp_build_pkg.sv lhj_bp_build_bank.sv lhj_bp_build_bank_props.sv
depth8: read_slang -D FORMAL -G QUEUE_DEPTH=8 --top lhj_bp_build_bank_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_mwq.sv lhj_bp_build_pkg.sv lhj_bp_build_bank.sv lhj_bp_build_bank_props.sv
prep -top lhj_bp_build_bank_formal
setundef -undriven -anyseq
setundef -zero -init
opt -fast
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_mwq.sv
rtl/units/lhj_bp_build_pkg.sv
rtl/units/lhj_bp_build_bank.sv
formal/lhj_bp_build_bank_props.sv
