+incdir+rtl/include
rtl/lib/rrm_ram_1r1w.v
rtl/lib/rrm_ram_1r1w_flops.v
rtl/lib/rrm_ram_1r1w_macro.v
rtl/lib/rrm_fifo.v
rtl/lib/rrm_skid.v
rtl/lib/rrm_rr_search.v
rtl/lib/rrm_rr_arb.v
-f rtl/units/shared.f
-f rtl/units/jobs.f
-f rtl/units/hcache.f
-f rtl/units/sched.f
-f rtl/units/cmd.f
-f rtl/units/regs.f
-f rtl/units/health.f
-f rtl/units/policy.f
-f rtl/units/xor.f
-f rtl/units/valley.f
-f rtl/units/soft.f
rtl/rrm_top.v
