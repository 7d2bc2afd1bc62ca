-f rtl/dn_rnic_sources.f
