rtl/risk/crl_risk.sv
