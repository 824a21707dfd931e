rtl/risk/crl_risk_session.sv
rtl/risk/crl_risk_count.sv
rtl/risk/crl_risk_check.sv
rtl/risk/crl_risk.sv
