formal/lhj_hash_props.sv
formal/lhj_bp_build_bank_props.sv
formal/lhj_bp_ctrl_seq_props.sv
formal/lhj_bp_wr_props.sv
formal/lhj_bp_probe_props.sv
formal/lhj_bp_emit_props.sv
