[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top lhj_rd_rotate_formal lhj_pkg.sv lhj_rd_rotate.sv lhj_rd_rotate_props.sv
prep -top lhj_rd_rotate_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/units/lhj_rd_rotate.sv
formal/lhj_rd_rotate_props.sv
