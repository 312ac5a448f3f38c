rtl/units/rrm_hcache_hash.v
rtl/units/rrm_hcache_lookup.v
rtl/units/rrm_hcache_update.v
rtl/units/rrm_hcache.v
