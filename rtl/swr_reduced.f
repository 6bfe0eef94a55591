// top: swr_top
-GSWR_TAD_EN=0
-GSWR_MON_EN=0
rtl/swr_pkg.sv
rtl/swr_det_pkg.sv
rtl/swr_ddnp_pkg.sv
rtl/swr_itr_pkg.sv
rtl/swr_lts_pkg.sv
rtl/swr_mon_pkg.sv
rtl/swr_ram_pkg.sv
rtl/macros/swr_fakeram_core.sv
rtl/macros/swr_fakeregfile_core.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/swr_reset_sync.sv
rtl/swr_adc_reg.sv
rtl/swr_ram_1r1w.sv
rtl/swr_ram_sp.sv
rtl/swr_fe.sv
rtl/swr_tad.sv
rtl/swr_itr_taps.sv
rtl/swr_itr_nco.sv
rtl/swr_itr_interp.sv
rtl/swr_itr_pack.sv
rtl/swr_itr_acq_add.sv
rtl/swr_itr_acq_mult.sv
rtl/swr_itr_acq_prod.sv
rtl/swr_itr_acq_ref.sv
rtl/swr_itr_acq_corr.sv
rtl/swr_itr_acq_phase.sv
rtl/swr_itr_acq_coef.sv
rtl/swr_itr_acq_weight.sv
rtl/swr_itr_acq_load.sv
rtl/swr_itr_acq_mm.sv
rtl/swr_itr_kn.sv
rtl/swr_itr_acq_fine.sv
rtl/swr_itr_acq.sv
rtl/swr_itr_loop.sv
rtl/swr_itr_sync.sv
rtl/swr_itr_seq.sv
rtl/swr_itr.sv
rtl/swr_eq_hold.sv
rtl/swr_eq_state.sv
rtl/swr_eq.sv
rtl/swr_det_framer.sv
rtl/swr_det_slotbuf.sv
rtl/swr_det_sched.sv
rtl/swr_det_acs.sv
rtl/swr_det_back.sv
rtl/swr_det_engine.sv
rtl/swr_det_delay.sv
rtl/swr_det_merge.sv
rtl/swr_det.sv
rtl/swr_ddnp_build.sv
rtl/swr_ddnp_lane.sv
rtl/swr_ddnp_adapt.sv
rtl/swr_ddnp.sv
rtl/swr_lts_err.sv
rtl/swr_lts_corr.sv
rtl/swr_lts_int.sv
rtl/swr_lts.sv
rtl/swr_mon_err.sv
rtl/swr_mon_hist.sv
rtl/swr_mon.sv
rtl/swr_cfg_commit.sv
rtl/swr_cfg_save.sv
rtl/swr_cfg.sv
rtl/swr_out_buf.sv
rtl/swr_out.sv
rtl/swr_top.sv
