rtl/order_pool/crl_order_pool.sv
