rtl/match/crl_match_fill.sv
rtl/match/crl_match.sv
