rtl/units/rrm_regs_cfg.v
rtl/units/rrm_regs_temp.v
rtl/units/rrm_regs.v
rtl/units/rrm_timebase.v
