+define+DN_NO_ATOMIC
-f rtl/dn_rnic_sources.f
