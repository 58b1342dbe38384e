[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/cmd/hh_cmd_jobs.v
prep -top hh_cmd_jobs

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/cmd/hh_cmd_jobs.v
prep -top hh_cmd_jobs

# The loop index ends one higher in the gate and is read by nothing after its loops
[match *]
gold-nomatch t
gate-nomatch t

[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
