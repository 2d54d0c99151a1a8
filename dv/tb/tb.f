+incdir+rtl
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/checkers
dv/checkers/srg_chk_pkg.sv
dv/checkers/srg_port_chk.sv
dv/checkers/srg_flow_chk.sv
dv/checkers/srg_regs_chk.sv
dv/checkers/srg_pilot_chk.sv
dv/checkers/srg_ileave_chk.sv
dv/checkers/srg_xcode_chk.sv
dv/checkers/srg_xcode_ref_chk.sv
dv/checkers/srg_ldpc_chk.sv
dv/checkers/srg_eq_chk.sv
dv/checkers/srg_cancel_chk.sv
dv/checkers/srg_llr_chk.sv
dv/checkers/srg_cancel_step_chk.sv
dv/checkers/srg_bmu_chk.sv
dv/checkers/srg_bcjr_psk8_chk.sv
dv/checkers/srg_psk8_select_chk.sv
dv/checkers/srg_psk8_frame_chk.sv
dv/checkers/srg_psk8_mode_chk.sv
dv/checkers/srg_est_chk.sv
dv/checkers/srg_mod_chk.sv
dv/tb/srg_tb_pkg.sv
dv/tb/tb.sv
dv/tb/srg_tb_port_bind.sv
dv/tb/srg_tb_bind.sv
dv/unit/flow/srg_top_flow_bind.sv
dv/unit/dec/dec_bind.sv
dv/unit/eq/eq_psk8_bind.sv
