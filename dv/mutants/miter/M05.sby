[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I {gold}/rtl/include {gold}/rtl/cmd/hh_cmd_fetch.v
read_verilog -sv {gold}/rtl/common/hh_fifo.v
hierarchy -top hh_cmd_fetch
proc
flatten
memory_map
opt_clean
cd hh_cmd_fetch
rename u_desc_fifo.wr_ptr_q fifo_wr_ptr
rename u_desc_fifo.rd_ptr_q fifo_rd_ptr
rename u_desc_fifo.count_q fifo_count_q
rename u_desc_fifo.mem_q[0] fifo_mem0
rename u_desc_fifo.mem_q[1] fifo_mem1
rename u_desc_fifo.mem_q[2] fifo_mem2
rename u_desc_fifo.mem_q[3] fifo_mem3
expose w:next_q w:credits_q w:beat_q w:rderr_q w:low_q w:fifo_*
cd ..
rename hh_cmd_fetch hh_cmd_fetch_gold
design -stash gold
read_verilog -sv -I {gate}/rtl/include {gate}/rtl/cmd/hh_cmd_fetch.v
read_verilog -sv {gate}/rtl/common/hh_fifo.v
hierarchy -top hh_cmd_fetch
proc
flatten
memory_map
opt_clean
cd hh_cmd_fetch
rename u_desc_fifo.wr_ptr_q fifo_wr_ptr
rename u_desc_fifo.rd_ptr_q fifo_rd_ptr
rename u_desc_fifo.count_q fifo_count_q
rename u_desc_fifo.mem_q[0] fifo_mem0
rename u_desc_fifo.mem_q[1] fifo_mem1
rename u_desc_fifo.mem_q[2] fifo_mem2
rename u_desc_fifo.mem_q[3] fifo_mem3
expose w:next_q w:credits_q w:beat_q w:rderr_q w:low_q w:fifo_*
cd ..
rename hh_cmd_fetch hh_cmd_fetch_gate
design -stash gate
design -copy-from gold -as hh_cmd_fetch_gold hh_cmd_fetch_gold
design -copy-from gate -as hh_cmd_fetch_gate hh_cmd_fetch_gate
read_verilog -sv -formal -I {gold}/rtl/include {gold}/dv/mutants/miter/M05_miter.sv
prep -top M05_miter
async2sync
