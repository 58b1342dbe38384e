[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/deq/hh_deq_popcount.v
prep -top hh_deq_popcount

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/deq/hh_deq_popcount.v
prep -top hh_deq_popcount

# The gate's extra padding step writes past the end of its level and is dropped
[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 20
