formal/lhj_fifo_props.sv
formal/lhj_mwq_props.sv
formal/lhj_rd_rotate_props.sv
formal/lhj_rd_props.sv
formal/lhj_hash_props.sv
formal/lhj_flush_props.sv
formal/lhj_hist_bank_props.sv
formal/lhj_ctrl_seq_props.sv
formal/lhj_fill_bank_props.sv
formal/lhj_fill_drain_props.sv
formal/lhj_fill_readout_props.sv
formal/lhj_meta_page_props.sv
formal/lhj_hist_page_props.sv
