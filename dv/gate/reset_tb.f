+incdir+rtl/include
dv/gate/tb_gate_reset.sv
