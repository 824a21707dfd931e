-f rtl/crl_sources.f
rtl/builds/crl_min.sv
