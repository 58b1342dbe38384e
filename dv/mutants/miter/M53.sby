[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/common/hh_fifo.v {gold}/rtl/deq/hh_deq_qload.v
hierarchy -top hh_deq_qload
proc
flatten
memory_map
opt_clean
cd hh_deq_qload
expose -dff
select -assert-count 159 o:*
cd ..
rename hh_deq_qload hh_deq_qload_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/common/hh_fifo.v {gate}/rtl/deq/hh_deq_qload.v
hierarchy -top hh_deq_qload
proc
flatten
memory_map
opt_clean
cd hh_deq_qload
expose -dff
select -assert-count 159 o:*
cd ..
rename hh_deq_qload hh_deq_qload_gate
design -stash gate
design -copy-from gold -as hh_deq_qload_gold hh_deq_qload_gold
design -copy-from gate -as hh_deq_qload_gate hh_deq_qload_gate
logger -werror "Resizing cell port"
read_verilog -sv -formal {gold}/dv/mutants/miter/M53_miter.sv
prep -top M53_miter
async2sync
