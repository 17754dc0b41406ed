[tasks]
bound
reach

[options]
bound: mode prove
reach: mode cover
reach: depth 40

[engines]
bound: abc pdr
reach: smtbmc yices

[script]
bound: read_slang -D FORMAL --top lhj_meta_page_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
reach: read_slang -D FORMAL -D LHJ_META_PAGE_REACH --top lhj_meta_page_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
prep -top lhj_meta_page_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_meta_page.sv
formal/lhj_meta_page_props.sv
