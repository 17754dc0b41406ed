[gold]
read_slang -D SYNTHESIS -I gold/common --top lhj_ctrl_m22_top gold/pkg/lhj_pkg.sv gold/units/lhj_ctrl_seq.sv formal/lhj_ctrl_m22_top.sv
prep -top lhj_ctrl_m22_top

[gate]
read_slang -D SYNTHESIS -I gate/common --top lhj_ctrl_m22_top gate/pkg/lhj_pkg.sv gate/units/lhj_ctrl_seq.sv formal/lhj_ctrl_m22_top.sv
prep -top lhj_ctrl_m22_top

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc yices
