[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhj_bp_ctrl_seq_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_bp_ctrl_check.sv lhj_bp_ctrl_seq.sv lhj_bp_ctrl_seq_props.sv
prep -top lhj_bp_ctrl_seq_formal
cutpoint lhj_bp_ctrl_seq_formal/w:u_dut.check_done
cutpoint lhj_bp_ctrl_seq_formal/w:u_dut.check_status
cutpoint lhj_bp_ctrl_seq_formal/w:u_dut.check_empty
cutpoint lhj_bp_ctrl_seq_formal/w:u_dut.region_addr
cutpoint lhj_bp_ctrl_seq_formal/w:u_dut.records_fit
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_assert.svh
rtl/units/lhj_bp_ctrl_check.sv
rtl/units/lhj_bp_ctrl_seq.sv
formal/lhj_bp_ctrl_seq_props.sv
