rtl/units/rrm_lmap.v
