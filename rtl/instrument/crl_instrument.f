rtl/instrument/crl_instrument.sv
