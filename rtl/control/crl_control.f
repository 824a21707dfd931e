rtl/control/crl_control_regs.sv
rtl/control/crl_control_cod.sv
rtl/control/crl_control_indicative.sv
rtl/control/crl_control.sv
