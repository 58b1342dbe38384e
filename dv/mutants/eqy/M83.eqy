[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/deq/hh_deq_logit.v
prep -top hh_deq_logit
memory_map
opt_clean

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/deq/hh_deq_logit.v
prep -top hh_deq_logit
memory_map
opt_clean

# The gate pads a row's position offset with more zero bits before it is added
# to the pass's base, and the sum is cut back to the position's width, so its
# bits are the same
[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
