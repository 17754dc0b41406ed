# Register core, engine
# Nets of the core are matched to those of the old register block by their
# names below u_core. read_data of the new block is only its own part of the
# read data, so it is left unmatched, and the old read_data meets the core's.
# The staging word indices and decodes are left to the partitions. They are
# functions of the address wires, and cut apart from them they take values
# that no address gives.
[gold]
read_slang -D SYNTHESIS -I gold/common --top lhj_bp_ctrl_regs gold/pkg/lhj_pkg.sv gold/pkg/lhj_bp_pkg.sv gold/common/lhj_axil_port.sv gold/units/lhj_bp_ctrl_regs.sv
prep -top lhj_bp_ctrl_regs
flatten

[gate]
read_slang -D SYNTHESIS -I gate/common --top lhj_bp_ctrl_regs gate/pkg/lhj_pkg.sv gate/pkg/lhj_bp_pkg.sv gate/common/lhj_axil_port.sv gate/common/lhj_regs_core.sv gate/units/lhj_bp_ctrl_regs.sv
prep -top lhj_bp_ctrl_regs
flatten

[match *]
gold-nomatch /desc_(read_)?index/
gold-nomatch /desc_(read|write)/
gate-nomatch /u_core\.desc_(read_)?index/
gate-nomatch /u_core\.desc_(read|write)/
gate-nomatch read_data
final-gold-match *
gold-match * u_core.\1

[strategy sat]
use sat
depth 1
