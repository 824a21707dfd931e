rtl/order_pool/crl_order_pool_free.sv
rtl/order_pool/crl_order_pool_session.sv
rtl/order_pool/crl_order_pool.sv
