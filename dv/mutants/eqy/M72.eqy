[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/kvf/hh_kvf_gate.v {gold}/rtl/kvf/hh_kvf_lane.v
read_verilog -sv -I {gold}/rtl/include {gold}/dv/mutants/eqy/M72_pair.v
prep -flatten -top M72_pair

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/kvf/hh_kvf_gate.v {gate}/rtl/kvf/hh_kvf_lane.v
read_verilog -sv -I {gold}/rtl/include {gold}/dv/mutants/eqy/M72_pair.v
prep -flatten -top M72_pair

# The gate sets bit 1 of the beat part for every layout but the quarter one,
# which sets both bits itself, and the lane reads bit 1 only for LOP_NIB_QUARTER.
# The operation and the part leave the gate in one register stage and cross the
# lane's command delay side by side, so they are left unmatched up to the lane's
# chunk mux, and the cone from the gate's state to the lane's outputs is
# proved whole. hh_kvf hands the V lane the same command word, delayed, and
# reads cmd_part nowhere else.
[match *]
gold-nomatch cmd_op
gold-nomatch cmd_part
gold-nomatch u_gate.op
gold-nomatch u_gate.part
gold-nomatch u_gate.cmd_op_q
gold-nomatch u_gate.cmd_part_q
gold-nomatch u_gate.cmd_op
gold-nomatch u_gate.cmd_part
gold-nomatch u_lane.cmd_op
gold-nomatch u_lane.cmd_part
gold-nomatch u_lane.side_s1
gold-nomatch u_lane.side_s2
gold-nomatch u_lane.op_s2
gold-nomatch u_lane.part_s2
gold-nomatch u_lane.nib_quarter
gold-nomatch u_lane.nib_half
gold-nomatch u_lane.nib_quarter_chunk
gate-nomatch cmd_op
gate-nomatch cmd_part
gate-nomatch u_gate.op
gate-nomatch u_gate.part
gate-nomatch u_gate.cmd_op_q
gate-nomatch u_gate.cmd_part_q
gate-nomatch u_gate.cmd_op
gate-nomatch u_gate.cmd_part
gate-nomatch u_lane.cmd_op
gate-nomatch u_lane.cmd_part
gate-nomatch u_lane.side_s1
gate-nomatch u_lane.side_s2
gate-nomatch u_lane.op_s2
gate-nomatch u_lane.part_s2
gate-nomatch u_lane.nib_quarter
gate-nomatch u_lane.nib_half
gate-nomatch u_lane.nib_quarter_chunk

[collect *]
group * \1

# The lane's 2,048-bit chunk mux is too wide for the SAT strategy to build its
# problem, so only induction runs on it.
[strategy sat]
use sat
depth 2
timeout 60

[strategy induction]
use sby
pin M72_pair.u_lane.chunk
depth 4
engine smtbmc bitwuzla
