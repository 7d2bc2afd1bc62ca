+define+DN_NO_SRQ
-f rtl/dn_rnic_sources.f
