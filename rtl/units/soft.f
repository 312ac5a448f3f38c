rtl/units/rrm_soft_wait.v
rtl/units/rrm_soft_slots.v
rtl/units/rrm_soft_combine.v
rtl/units/rrm_soft_readout.v
rtl/units/rrm_soft_count.v
rtl/units/rrm_soft_refine.v
rtl/units/rrm_soft.v
