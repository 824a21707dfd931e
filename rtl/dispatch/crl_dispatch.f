rtl/dispatch/crl_dispatch.sv
