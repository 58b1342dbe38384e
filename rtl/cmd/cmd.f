rtl/cmd/hh_cmd_regs.v
rtl/cmd/hh_cmd_fetch.v
rtl/cmd/hh_cmd_parse.v
rtl/cmd/hh_cmd_jobs.v
rtl/cmd/hh_cmd_cmpl.v
rtl/cmd/hh_cmd.v
