[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/out/hh_out.v {gold}/rtl/common/hh_fifo.v
read_verilog -sv -lib -I {gold}/rtl/include {gold}/rtl/out/hh_out_row.v
hierarchy -top hh_out
proc
flatten
opt_clean
select -assert-count 1 w:out_slice_q %co* o:* %i
select -assert-count 1 w:out_slice_q %co* o:out_rd_slice %i
cutpoint t:hh_out_row
hierarchy -top hh_out
rename hh_out hh_out_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/out/hh_out.v {gate}/rtl/common/hh_fifo.v
read_verilog -sv -lib -I {gate}/rtl/include {gate}/rtl/out/hh_out_row.v
hierarchy -top hh_out
proc
flatten
opt_clean
select -assert-count 1 w:out_slice_q %co* o:* %i
select -assert-count 1 w:out_slice_q %co* o:out_rd_slice %i
cutpoint t:hh_out_row
hierarchy -top hh_out
rename hh_out hh_out_gate
design -stash gate
design -copy-from gold -as hh_out_gold hh_out_gold
design -copy-from gate -as hh_out_gate hh_out_gate
read_verilog -sv -formal -I {gold}/rtl/include {gold}/dv/mutants/miter/M25_miter.sv
prep -top M25_miter
async2sync
