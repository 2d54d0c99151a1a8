+incdir+rtl
rtl/srg_xc_expander.v
rtl/srg_bmu_pipe.v
rtl/srg_bmu.v
