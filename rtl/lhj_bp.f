+incdir+rtl/common
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_rst_sync.sv
rtl/common/lhj_fifo.sv
rtl/common/lhj_mwq.sv
rtl/common/lhj_ram_1p.sv
rtl/common/lhj_ram_1r1w.sv
rtl/common/lhj_axil_port.sv
rtl/common/lhj_regs_core.sv
rtl/units/lhj_ctrl_ring.sv
rtl/units/lhj_rd_rotate.sv
rtl/units/lhj_rd_walk.sv
rtl/units/lhj_rd.sv
rtl/units/lhj_hash.sv
rtl/units/lhj_bp_ctrl_regs.sv
rtl/units/lhj_bp_ctrl_cpl.sv
rtl/units/lhj_bp_ctrl_check.sv
rtl/units/lhj_bp_ctrl_seq.sv
rtl/units/lhj_bp_ctrl.sv
rtl/units/lhj_bp_rd.sv
rtl/units/lhj_bp_build_pkg.sv
rtl/units/lhj_bp_build_bank.sv
rtl/units/lhj_bp_build_links.sv
rtl/units/lhj_bp_build.sv
rtl/units/lhj_bp_table.sv
rtl/pkg/lhj_bp_probe_pkg.sv
rtl/units/lhj_bp_probe_store.sv
rtl/units/lhj_bp_probe_match.sv
rtl/units/lhj_bp_probe_hold.sv
rtl/units/lhj_bp_probe_head.sv
rtl/units/lhj_bp_probe_hop.sv
rtl/units/lhj_bp_probe_context.sv
rtl/units/lhj_bp_probe.sv
rtl/units/lhj_bp_emit_pack.sv
rtl/units/lhj_bp_emit.sv
rtl/units/lhj_bp_wr_stream.sv
rtl/units/lhj_bp_wr.sv
rtl/top/lhj_bp_top.sv
