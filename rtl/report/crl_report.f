rtl/report/crl_report.sv
