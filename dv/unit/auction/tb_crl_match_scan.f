rtl/crl_pkg.sv
rtl/match/crl_match_scan.sv
dv/unit/auction/tb_crl_match_scan.sv
