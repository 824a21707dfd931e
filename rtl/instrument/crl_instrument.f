rtl/instrument/crl_instrument_divider.sv
rtl/instrument/crl_instrument.sv
