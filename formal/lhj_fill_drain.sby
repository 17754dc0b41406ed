[tasks]
order
complete

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -D FORMAL -D LHJ_FILL_DRAIN_ORDER --top lhj_fill_drain_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_fill_drain.sv lhj_fill_readout.sv lhj_fill_drain_props.sv lhj_fill_readout_props.sv
complete: read_slang -D FORMAL -D LHJ_FILL_DRAIN_COMPLETE --top lhj_fill_drain_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_fill_drain.sv lhj_fill_readout.sv lhj_fill_drain_props.sv lhj_fill_readout_props.sv
prep -top lhj_fill_drain_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/units/lhj_fill_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_fill_drain.sv
rtl/units/lhj_fill_readout.sv
formal/lhj_fill_drain_props.sv
formal/lhj_fill_readout_props.sv
