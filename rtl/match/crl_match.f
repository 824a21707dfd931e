rtl/match/crl_match.sv
