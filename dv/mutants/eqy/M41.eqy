[gold]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/score/hh_score_qbank.v
chparam -set NUM_ROWS 2 hh_score_qbank
prep -top hh_score_qbank
memory_map
opt_clean

[gate]
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/score/hh_score_qbank.v
chparam -set NUM_ROWS 2 hh_score_qbank
prep -top hh_score_qbank
memory_map
opt_clean

# The loop index ends one higher in the gate, and its extra pass writes past the
# end of both tree-mask arrays, which drops the write. Two rows keep the query
# read small enough to prove, and the extra pass is the same at every row count.
# The query arrays are mapped to registers, so that each word is matched by name.
[match *]
gold-nomatch t
gate-nomatch t

[collect *]
group * \1

# The query read is a 4,096-bit AND-OR mux, on which the SAT strategy never
# finishes building its problem, so only PDR runs on it.
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
pin hh_score_qbank.score_rd_query
