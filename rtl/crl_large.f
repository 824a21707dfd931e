-f rtl/crl_sources.f
rtl/builds/crl_large.sv
