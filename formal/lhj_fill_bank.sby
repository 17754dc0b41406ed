[tasks]
state
rows
words

[options]
state: mode prove
rows: mode bmc
rows: depth 14
words: mode bmc
words: depth 10

[engines]
state: abc pdr
rows: abc bmc3
words: abc bmc3

[script]
state: read_slang -D FORMAL -D LHJ_FILL_BANK_STATE --top lhj_fill_bank_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_mwq.sv lhj_ram_1r1w.sv lhj_ram_1p.sv lhj_fill_bank.sv lhj_fill_bank_props.sv
rows: read_slang -D FORMAL -D LHJ_FILL_BANK_ROWS --top lhj_fill_bank_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_mwq.sv lhj_ram_1r1w.sv lhj_ram_1p.sv lhj_fill_bank.sv lhj_fill_bank_props.sv
words: read_slang -D FORMAL -D LHJ_FILL_BANK_WORDS --top lhj_fill_bank_formal lhj_pkg.sv lhj_fill_pkg.sv lhj_fifo.sv lhj_mwq.sv lhj_ram_1r1w.sv lhj_ram_1p.sv lhj_fill_bank.sv lhj_fill_bank_props.sv
prep -top lhj_fill_bank_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/units/lhj_fill_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/common/lhj_mwq.sv
rtl/common/lhj_ram_1r1w.sv
rtl/common/lhj_ram_1p.sv
rtl/units/lhj_fill_bank.sv
formal/lhj_fill_bank_props.sv
