[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhj_fill_readout_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_fill_readout.sv lhj_fill_readout_props.sv
prep -top lhj_fill_readout_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/units/lhj_fill_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_fill_readout.sv
formal/lhj_fill_readout_props.sv
