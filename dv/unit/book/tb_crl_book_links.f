-f dv/unit/book/tb_crl_book.f
dv/unit/book/crl_match_link_check.sv
