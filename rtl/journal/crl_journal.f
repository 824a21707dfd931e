rtl/journal/crl_journal.sv
