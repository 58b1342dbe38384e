[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/rope/hh_rope_wr.v
prep -top hh_rope_wr

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/rope/hh_rope_wr.v
prep -top hh_rope_wr

# The gate's extra loop pass writes a frequency word past the end of the beat
# register, which drops the write, and the loop index ends one higher and is read
# by nothing after its loops.
[match *]
gold-nomatch w
gate-nomatch w

[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
