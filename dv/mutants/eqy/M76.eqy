[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/common/hh_fifo.v {gold}/rtl/common/hh_ram_sp.v {gold}/rtl/kvf/hh_kvf_scale.v
read_verilog -lib {gold}/dv/models/fakeram7_64x256.v
prep -top hh_kvf_scale
memory_map
opt_clean

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/common/hh_fifo.v {gate}/rtl/common/hh_ram_sp.v {gate}/rtl/kvf/hh_kvf_scale.v
read_verilog -lib {gold}/dv/models/fakeram7_64x256.v
prep -top hh_kvf_scale
memory_map
opt_clean

# The gate compares left_q with a constant two bits wider, which is the same
# value, so the end-of-run compare does not change. The ring macros are left as
# black boxes, with their outputs matched by instance, because only the FIFO of
# issued bursts is small enough to map to registers.
[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
