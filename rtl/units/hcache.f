rtl/units/rrm_hcache_hash.v
rtl/units/rrm_hcache_coef.v
rtl/units/rrm_hcache_temp.v
rtl/units/rrm_hcache_lookup.v
rtl/units/rrm_hcache_update.v
rtl/units/rrm_hcache.v
