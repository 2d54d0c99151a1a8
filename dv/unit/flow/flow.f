+incdir+dv/checkers
-f rtl/srg_ram_sim.f
rtl/srg_preamble.v
rtl/srg_ingress.v
rtl/srg_loop.v
rtl/srg_egress.v
dv/checkers/srg_chk_pkg.sv
dv/checkers/srg_flow_chk.sv
dv/checkers/srg_est_chk.sv
dv/checkers/srg_mod_chk.sv
dv/unit/flow/tb_flow_bind.sv
dv/unit/flow/tb_flow.sv
