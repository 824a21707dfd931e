-f rtl/crl_sources.f
rtl/builds/crl_default.sv
