[tasks]
rows2
rows4

[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
rows2: read_slang -D FORMAL -G ROWS=2 --top lhj_hist_bank_formal lhj_pkg.sv lhj_ram_1r1w.sv lhj_hist_bank.sv lhj_hist_bank_props.sv
rows4: read_slang -D FORMAL -G ROWS=4 --top lhj_hist_bank_formal lhj_pkg.sv lhj_ram_1r1w.sv lhj_hist_bank.sv lhj_hist_bank_props.sv
prep -top lhj_hist_bank_formal
cutpoint lhj_hist_bank_formal/w:u_dut.ram_rdata
opt_clean

[files]
rtl/pkg/lhj_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_ram_1r1w.sv
rtl/units/lhj_hist_bank.sv
formal/lhj_hist_bank_props.sv
