-f dv/tb/tb_ports.f
dv/checkers/hh_cmd_chk.sv
dv/checkers/hh_mport_chk.sv
dv/checkers/hh_seq_chk.sv
dv/checkers/hh_bt_chk.sv
dv/checkers/hh_kvf_chk.sv
dv/checkers/hh_kvf_ahead_chk.sv
dv/checkers/hh_kvf_slot_chk.sv
dv/checkers/hh_kvf_scale_chk.sv
dv/checkers/hh_kvf_gate_prop_chk.sv
dv/checkers/hh_deq_chk.sv
dv/checkers/hh_rope_chk.sv
dv/checkers/hh_rope_bank_chk.sv
dv/checkers/hh_score_chk.sv
dv/checkers/hh_logit_chk.sv
dv/checkers/hh_out_chk.sv
dv/checkers/hh_wgt_chk.sv
dv/checkers/hh_wgt_row_chk.sv
dv/checkers/hh_mrg_chk.sv
dv/checkers/hh_cover_chk.sv
dv/checkers/hh_mport_prop_chk.sv
dv/checkers/hh_mport_progress_chk.sv
dv/checkers/hh_cmd_cmpl_prop_chk.sv
dv/checkers/hh_kvf_ids_chk.sv
dv/checkers/hh_fifo_prop_chk.sv
dv/checkers/hh_skid_chk.sv
