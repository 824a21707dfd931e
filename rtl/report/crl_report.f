rtl/report/crl_report_map.sv
rtl/report/crl_report_serial.sv
rtl/report/crl_report_port.sv
rtl/report/crl_report_feed.sv
rtl/report/crl_report.sv
