+incdir+rtl
+incdir+dv/model
+incdir+dv/checkers
-f rtl/srg_ram_sim.f
rtl/srg_xc_coder.v
rtl/srg_xc_expander.v
rtl/srg_ileave.v
rtl/srg_ldpc_rot.v
rtl/srg_ldpc_dp.v
rtl/srg_ldpc_sched.v
rtl/srg_dec.v
dv/checkers/srg_chk_pkg.sv
dv/checkers/srg_ldpc_chk.sv
dv/checkers/srg_ileave_chk.sv
dv/checkers/srg_xcode_chk.sv
dv/unit/dec/dec_bind.sv
dv/unit/dec/tb_dec.sv
