[tasks]
count
derived
reach

[options]
count: mode bmc
count: depth 16
derived: mode bmc
derived: depth 8
reach: mode cover
reach: depth 16

[engines]
count: smtbmc yices
derived: smtbmc bitwuzla
reach: smtbmc yices

[script]
count: read_slang -D FORMAL --top lhj_hist_page_formal lhj_pkg.sv lhj_fifo.sv lhj_ram_1p.sv lhj_ram_1r1w.sv lhj_hist_page.sv lhj_hist_page_props.sv
derived: read_slang -D FORMAL -D LHJ_HIST_PAGE_DERIVED --top lhj_hist_page_formal lhj_pkg.sv lhj_fifo.sv lhj_ram_1p.sv lhj_ram_1r1w.sv lhj_hist_page.sv lhj_hist_page_props.sv
reach: read_slang -D FORMAL -D LHJ_HIST_PAGE_REACH --top lhj_hist_page_formal lhj_pkg.sv lhj_fifo.sv lhj_ram_1p.sv lhj_ram_1r1w.sv lhj_hist_page.sv lhj_hist_page_props.sv
prep -top lhj_hist_page_formal
cutpoint lhj_hist_page_formal/w:u_dut.page_lines

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/common/lhj_ram_1p.sv
rtl/common/lhj_ram_1r1w.sv
rtl/units/lhj_hist_page.sv
formal/lhj_hist_page_props.sv
