rtl/journal/crl_journal_rob.sv
rtl/journal/crl_journal_writer.sv
rtl/journal/crl_journal_replay.sv
rtl/journal/crl_journal.sv
