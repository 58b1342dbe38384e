[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/kvf/hh_kvf_lane.v {gold}/rtl/kvf/hh_kvf.v
read_verilog -lib -sv -I {gold}/rtl/include {gold}/rtl/common/hh_fifo.v {gold}/rtl/common/hh_skid.v {gold}/rtl/common/hh_ram_sp.v
read_verilog -lib -sv -I {gold}/rtl/include {gold}/rtl/kvf/hh_kvf_plan.v {gold}/rtl/kvf/hh_kvf_port.v {gold}/rtl/kvf/hh_kvf_scale.v {gold}/rtl/kvf/hh_kvf_gate.v {gold}/rtl/kvf/hh_kvf_ahead.v
prep -top hh_kvf

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/kvf/hh_kvf_lane.v {gate}/rtl/kvf/hh_kvf.v
read_verilog -lib -sv -I {gate}/rtl/include {gate}/rtl/common/hh_fifo.v {gate}/rtl/common/hh_skid.v {gate}/rtl/common/hh_ram_sp.v
read_verilog -lib -sv -I {gate}/rtl/include {gate}/rtl/kvf/hh_kvf_plan.v {gate}/rtl/kvf/hh_kvf_port.v {gate}/rtl/kvf/hh_kvf_scale.v {gate}/rtl/kvf/hh_kvf_gate.v {gate}/rtl/kvf/hh_kvf_ahead.v
prep -top hh_kvf

# The gate ties the V lane's command tag to all ones. That tag reaches only the
# lane's out_tag, which hh_kvf leaves unconnected (v_tag_unused), so both lanes
# are compared whole and the lane's tag path is left unmatched. Every other unit
# of hh_kvf is the same file in both copies and is kept as a black box, whose
# inputs are proved equal and whose outputs are matched by instance.
[match *]
gold-nomatch side_s1
gold-nomatch side_s2
gold-nomatch tag_s2
gold-nomatch out_tag_q
gold-nomatch out_tag
gold-nomatch v_tag_unused
gate-nomatch side_s1
gate-nomatch side_s2
gate-nomatch tag_s2
gate-nomatch out_tag_q
gate-nomatch out_tag
gate-nomatch v_tag_unused

[collect *]
group * \1

# The lanes' 2,048-bit chunk muxes are too wide for the SAT strategy to build its
# problem, so only induction runs on them.
[strategy sat]
use sat
depth 2
timeout 60

[strategy induction]
use sby
pin hh_kvf.u_klane.chunk
pin hh_kvf.u_vlane.chunk
depth 4
engine smtbmc bitwuzla
