[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/common/hh_fifo.v {gold}/rtl/seq/hh_seq_recq.v {gold}/rtl/seq/hh_seq.v
prep -top hh_seq

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/common/hh_fifo.v {gate}/rtl/seq/hh_seq_recq.v {gate}/rtl/seq/hh_seq.v
prep -top hh_seq

# The gate's extra loop pass writes a row token past the end of the record, which
# drops the write, and the loop index ends one higher and is read by nothing after
# its loops.
[match *]
gold-nomatch i
gate-nomatch i

# One partition per signal rather than per bit
[collect *]
group * \1

# Induction first, then PDR for the wide compare and add cones where it times out
[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
