rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/order_pool/crl_order_pool.f
-f rtl/ladder/crl_ladder.f
-f rtl/match/crl_match.f
-f rtl/auction/crl_auction.f
dv/unit/book/crl_book_model_pkg.sv
dv/unit/book/tb_crl_book.sv
dv/unit/book/tb_crl_book_default.sv
dv/unit/book/tb_crl_book_lean.sv
dv/unit/book/tb_crl_book_large.sv
