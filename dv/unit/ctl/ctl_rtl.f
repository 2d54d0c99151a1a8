+incdir+rtl
rtl/srg_delay.v
rtl/srg_bcjr_psk8.v
rtl/srg_bcjr_ctl.v
