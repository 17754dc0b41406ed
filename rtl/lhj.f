+incdir+rtl/common
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_rst_sync.sv
rtl/common/lhj_fifo.sv
rtl/common/lhj_mwq.sv
rtl/common/lhj_ram_1p.sv
rtl/common/lhj_ram_1r1w.sv
rtl/common/lhj_axil_port.sv
rtl/common/lhj_regs_core.sv
rtl/units/lhj_ctrl_regs.sv
rtl/units/lhj_ctrl_ring.sv
rtl/units/lhj_ctrl_seq.sv
rtl/units/lhj_ctrl.sv
rtl/units/lhj_rd_rotate.sv
rtl/units/lhj_rd_walk.sv
rtl/units/lhj_rd.sv
rtl/units/lhj_hash.sv
rtl/units/lhj_hist_bank.sv
rtl/units/lhj_hist_count.sv
rtl/units/lhj_hist_prefix.sv
rtl/units/lhj_hist_cursor.sv
rtl/units/lhj_hist_page_ring.sv
rtl/units/lhj_hist_page.sv
rtl/units/lhj_hist.sv
rtl/units/lhj_fill_pkg.sv
rtl/units/lhj_fill_dispatch.sv
rtl/units/lhj_fill_bank.sv
rtl/units/lhj_fill_readout.sv
rtl/units/lhj_fill_drain.sv
rtl/units/lhj_fill.sv
rtl/units/lhj_flush.sv
rtl/units/lhj_meta.sv
rtl/units/lhj_meta_page.sv
rtl/top/lhj_top.sv
