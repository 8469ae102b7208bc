+incdir+rtl
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_64x22.v
rtl/brq_axim.v
rtl/brq_axim_slice.v
rtl/brq_code.v
rtl/brq_code_cache.v
rtl/brq_code_lane.v
rtl/brq_code_load.v
rtl/brq_code_lru.v
rtl/brq_code_nco.v
rtl/brq_code_sign.v
rtl/brq_det.v
rtl/brq_det_back.v
rtl/brq_det_capture.v
rtl/brq_det_div.v
rtl/brq_det_list.v
rtl/brq_det_mean.v
rtl/brq_det_out.v
rtl/brq_det_peaks.v
rtl/brq_det_rank.v
rtl/brq_det_test.v
rtl/brq_det_top4.v
rtl/brq_fft.v
rtl/brq_fft_bf.v
rtl/brq_fft_cmul.v
rtl/brq_fft_delay.v
rtl/brq_fft_norm.v
rtl/brq_fft_pair.v
rtl/brq_fft_radix2.v
rtl/brq_fft_spec.v
rtl/brq_fft_swap.v
rtl/brq_fft_twiddle.v
rtl/brq_fold.v
rtl/brq_fold_acc.v
rtl/brq_fold_out.v
rtl/brq_fold_trig.v
rtl/brq_fold_wipe.v
rtl/brq_ncacc.v
rtl/brq_ncacc_banks.v
rtl/brq_ncacc_power.v
rtl/brq_ncacc_rows.v
rtl/brq_ram_macro.v
rtl/brq_ram_sp.v
rtl/brq_regs.v
rtl/brq_regs_ctx.v
rtl/brq_sched.v
rtl/brq_sched_arb.v
rtl/brq_sched_cd.v
rtl/brq_sched_cd_check.v
rtl/brq_sched_check.v
rtl/brq_sched_ctx.v
rtl/brq_sched_fetch.v
rtl/brq_sched_grant.v
rtl/brq_sched_launch.v
rtl/brq_sched_quota.v
rtl/brq_sched_release.v
rtl/brq_sched_store.v
rtl/brq_sched_write.v
rtl/brq_snap.v
rtl/brq_snap_counter.v
rtl/brq_snap_pin.v
rtl/brq_snap_read.v
rtl/brq_snap_span.v
rtl/brq_top.v
