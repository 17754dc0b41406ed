[tasks]
push2_depth4
push4_depth4
push4_depth8

[options]
mode prove

[engines]
abc pdr

[script]
push2_depth4: read_slang -D FORMAL -G PUSH=2 -G DEPTH=4 --top lhj_mwq_formal lhj_mwq.sv lhj_mwq_props.sv
push4_depth4: read_slang -D FORMAL -G PUSH=4 -G DEPTH=4 --top lhj_mwq_formal lhj_mwq.sv lhj_mwq_props.sv
push4_depth8: read_slang -D FORMAL -G PUSH=4 -G DEPTH=8 --top lhj_mwq_formal lhj_mwq.sv lhj_mwq_props.sv
prep -top lhj_mwq_formal

[files]
rtl/common/lhj_mwq.sv
rtl/common/lhj_assert.svh
formal/lhj_mwq_props.sv
