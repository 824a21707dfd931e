+incdir+formal/release_order
rtl/crl_pkg.sv
rtl/common/crl_ram_1r1w.sv
rtl/dispatch/crl_dispatch.sv
formal/scoreboard/crl_formal_scoreboard.sv
formal/scoreboard/tb_crl_formal_scoreboard.sv
