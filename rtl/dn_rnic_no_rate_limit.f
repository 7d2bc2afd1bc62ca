+define+DN_NO_RATE_LIMIT
-f rtl/dn_rnic_sources.f
