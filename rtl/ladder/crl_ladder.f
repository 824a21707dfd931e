rtl/ladder/crl_ladder.sv
