rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/journal/crl_journal.f
dv/unit/journal/tb_crl_journal_host.sv
dv/unit/journal/tb_crl_journal.sv
dv/unit/journal/tb_crl_journal_wide.sv
