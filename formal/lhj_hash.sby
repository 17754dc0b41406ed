[tasks]
partition
bucket

[options]
mode prove

[engines]
abc pdr

[script]
partition: read_slang -D FORMAL --top lhj_hash_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_hash.sv lhj_hash_props.sv
bucket: read_slang -D FORMAL --top lhj_hash_bucket_formal lhj_pkg.sv lhj_bp_pkg.sv lhj_fifo.sv lhj_hash.sv lhj_hash_props.sv
partition: prep -top lhj_hash_formal
bucket: prep -top lhj_hash_bucket_formal

[files]
rtl/pkg/lhj_pkg.sv
rtl/pkg/lhj_bp_pkg.sv
rtl/common/lhj_assert.svh
rtl/common/lhj_fifo.sv
rtl/units/lhj_hash.sv
formal/lhj_hash_props.sv
