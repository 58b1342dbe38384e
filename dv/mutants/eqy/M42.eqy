[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/common/hh_fifo.v {gold}/rtl/deq/hh_deq_popcount.v {gold}/rtl/deq/hh_deq_tree.v {gold}/rtl/deq/hh_deq_qload.v
prep -top hh_deq_qload

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/common/hh_fifo.v {gate}/rtl/deq/hh_deq_popcount.v {gate}/rtl/deq/hh_deq_tree.v {gate}/rtl/deq/hh_deq_qload.v
prep -top hh_deq_qload

# The gate widens one addend by two zero bits, and the sum is cut back to the
# counter's width, so its low bits are the same
[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
