rtl/units/rrm_health.v
