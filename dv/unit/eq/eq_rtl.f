+incdir+rtl
rtl/srg_xc_coder.v
rtl/srg_xc_expander.v
rtl/srg_acs_pick.v
rtl/srg_acs_fold.v
rtl/srg_acs_psk8_state.v
rtl/srg_cancel.v
rtl/srg_bmu_pipe.v
rtl/srg_bmu.v
rtl/srg_acs_fwd.v
rtl/srg_acs_bwd.v
rtl/srg_llr_ext.v
rtl/srg_llr.v
rtl/srg_delay.v
rtl/srg_bcjr_psk8.v
rtl/srg_bcjr_ctl.v
rtl/srg_eq.v
