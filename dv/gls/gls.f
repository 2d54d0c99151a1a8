+incdir+rtl
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/checkers
+define+SRG_REDUCED
+define+SRG_GLS
dv/checkers/srg_chk_pkg.sv
dv/checkers/srg_port_chk.sv
dv/gls/srg_gls_top.sv
dv/tb/srg_tb_pkg.sv
dv/tb/tb.sv
dv/tb/srg_tb_port_bind.sv
