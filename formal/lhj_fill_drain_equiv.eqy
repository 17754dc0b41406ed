[gold]
read_slang -D SYNTHESIS -I gold/common --top lhj_fill_drain -G PARTITION_BITS_MAX=12 gold/pkg/lhj_pkg.sv gold/units/lhj_fill_pkg.sv gold/common/lhj_fifo.sv gold/units/lhj_fill_drain.sv
prep -top lhj_fill_drain

[gate]
read_slang -D SYNTHESIS -I gate/common --top lhj_fill_drain -G PARTITION_BITS_MAX=12 gate/pkg/lhj_pkg.sv gate/units/lhj_fill_pkg.sv gate/common/lhj_fifo.sv gate/units/lhj_fill_drain.sv
prep -top lhj_fill_drain

# Leave the chunk views of the two 4,096-bit inputs unmatched. Matched, they
# add one partition for each bit, and the proof no longer ends in minutes.
[match *]
gold-nomatch held_chunks
gold-nomatch nonempty_chunks
gate-nomatch held_chunks
gate-nomatch nonempty_chunks

[strategy sat]
use sat
depth 1
