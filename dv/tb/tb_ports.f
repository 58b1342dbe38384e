+incdir+rtl/include
dv/tb/tb_pkg.sv
dv/tb/tb_hbm_rd.sv
dv/tb/tb_hbm_wr.sv
dv/tb/tb_hbm.sv
dv/tb/tb_host.sv
dv/tb/tb_top.sv
dv/checkers/hh_axi_rd_chk.sv
dv/checkers/hh_axi_wr_chk.sv
dv/checkers/hh_axi_lite_chk.sv
dv/checkers/hh_top_chk.sv
