rtl/match/crl_match_pkg.sv
rtl/match/crl_match_top.sv
rtl/match/crl_match_walk.sv
rtl/match/crl_match_fill.sv
rtl/match/crl_match_sched.sv
rtl/match/crl_match_resolve.sv
rtl/match/crl_match_named.sv
rtl/match/crl_match_record.sv
rtl/match/crl_match_write.sv
rtl/match/crl_match_outcome.sv
rtl/match/crl_match_exec.sv
rtl/match/crl_match_sums.sv
rtl/match/crl_match_account.sv
rtl/match/crl_match_best.sv
rtl/match/crl_match_step.sv
rtl/match/crl_match_follow.sv
rtl/match/crl_match_pipe.sv
rtl/match/crl_match_ports.sv
rtl/match/crl_match.sv
