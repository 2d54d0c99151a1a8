+incdir+rtl
+incdir+dv/model
+incdir+dv/tb
dv/checkers/srg_port_chk.sv
dv/tb/srg_tb_pkg.sv
dv/tb/tb.sv
dv/tb/srg_tb_bind.sv
