# Read manager split, partitioner's parameters
# The reorder buffer is left as a black box in both copies, so its ports are
# compared and its 65,536 bits stay out of the proof. Nets of the walk are
# matched to those of the old module by their names below u_walk.
[gold]
read_slang -D SYNTHESIS -I gold/common --blackboxed-module lhj_ram_1r1w --top lhj_rd gold/pkg/lhj_pkg.sv gold/common/lhj_fifo.sv gold/common/lhj_ram_1r1w.sv gold/units/lhj_rd_rotate.sv gold/units/lhj_rd.sv
prep -top lhj_rd
flatten

[gate]
read_slang -D SYNTHESIS -I gate/common --blackboxed-module lhj_ram_1r1w --top lhj_rd gate/pkg/lhj_pkg.sv gate/common/lhj_fifo.sv gate/common/lhj_ram_1r1w.sv gate/units/lhj_rd_rotate.sv gate/units/lhj_rd_walk.sv gate/units/lhj_rd.sv
prep -top lhj_rd
flatten

[match *]
final-gold-match *
gold-match * u_walk.\1

[strategy sat]
use sat
depth 1
