+incdir+rtl
rtl/srg_ram_1r1w.v
rtl/srg_ram_1p.v
rtl/srg_regs.v
rtl/srg_regs_est.v
rtl/srg_prof_check.v
rtl/srg_preamble.v
rtl/srg_ingress.v
rtl/srg_loop.v
rtl/srg_egress.v
rtl/srg_pilot.v
rtl/srg_cancel.v
rtl/srg_bmu.v
rtl/srg_bmu_pipe.v
rtl/srg_acs_fwd.v
rtl/srg_acs_bwd.v
rtl/srg_acs_pick.v
rtl/srg_acs_fold.v
rtl/srg_acs_psk8_state.v
rtl/srg_llr.v
rtl/srg_llr_ext.v
rtl/srg_xc_coder.v
rtl/srg_xc_expander.v
rtl/srg_delay.v
rtl/srg_bcjr_psk8.v
rtl/srg_bcjr_ctl.v
rtl/srg_eq.v
rtl/srg_ileave.v
rtl/srg_ldpc_dp.v
rtl/srg_ldpc_rot.v
rtl/srg_ldpc_sched.v
rtl/srg_dec.v
rtl/srg_top.v
