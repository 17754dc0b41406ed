[tasks]
bound
reach
walk
walk_reach

[options]
bound: mode prove
reach: mode cover
reach: depth 40
walk: mode prove
walk_reach: mode cover
walk_reach: depth 40

[engines]
bound: abc pdr
reach: smtbmc yices
walk: abc pdr
walk_reach: smtbmc yices

[script]
bound: read_slang -D FORMAL --top lhj_meta_page_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
reach: read_slang -D FORMAL -D LHJ_META_PAGE_REACH --top lhj_meta_page_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
walk: read_slang -D FORMAL -D LHJ_META_PAGE_WALK --top lhj_meta_page_walk_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
walk_reach: read_slang -D FORMAL -D LHJ_META_PAGE_WALK -D LHJ_META_PAGE_REACH --top lhj_meta_page_walk_formal lhj_pkg.sv lhj_fifo.sv lhj_meta_page.sv lhj_meta_page_props.sv
bound: prep -top lhj_meta_page_formal
reach: prep -top lhj_meta_page_formal
walk: prep -top lhj_meta_page_walk_formal
walk_reach: prep -top lhj_meta_page_walk_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_meta_page.sv
formal/lhj_meta_page_props.sv
