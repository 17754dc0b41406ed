+incdir+rtl/common
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_rst_sync.sv
rtl/common/lhj_fifo.sv
rtl/common/lhj_mwq.sv
rtl/common/lhj_ram_1p.sv
rtl/common/lhj_ram_1r1w.sv
rtl/units/lhj_ctrl.sv
rtl/units/lhj_rd.sv
rtl/units/lhj_hash.sv
rtl/units/lhj_hist.sv
rtl/units/lhj_fill.sv
rtl/units/lhj_flush.sv
rtl/units/lhj_meta.sv
rtl/top/lhj_top.sv
