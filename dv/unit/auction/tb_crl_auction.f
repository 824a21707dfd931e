rtl/crl_pkg.sv
rtl/auction/crl_auction.sv
dv/unit/auction/tb_crl_auction.sv
