rtl/units/rrm_valley_flank.v
rtl/units/rrm_valley_steer.v
rtl/units/rrm_valley_fit.v
rtl/units/rrm_valley.v
