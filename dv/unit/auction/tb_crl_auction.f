rtl/crl_pkg.sv
-f rtl/auction/crl_auction.f
dv/unit/auction/tb_crl_auction.sv
