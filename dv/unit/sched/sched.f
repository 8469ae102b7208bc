+incdir+rtl
rtl/brq_ram_sp.v
rtl/brq_ram_macro.v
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
