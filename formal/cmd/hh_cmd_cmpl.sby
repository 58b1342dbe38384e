[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -I . hh_cmd_cmpl.v hh_cmd_cmpl_prove.sv --top hh_cmd_cmpl_prove
prep -top hh_cmd_cmpl_prove
async2sync

[files]
../../rtl/include/hh_defs.vh
../../rtl/include/hh_desc.vh
../../rtl/include/hh_regs.vh
../../rtl/cmd/hh_cmd_cmpl.v
hh_cmd_cmpl_prove.sv
