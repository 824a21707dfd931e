rtl/control/crl_control.sv
