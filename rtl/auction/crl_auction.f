rtl/auction/crl_auction.sv
