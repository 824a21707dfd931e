rtl/common/crl_ram_1rw.sv
rtl/common/crl_ram_1r1w.sv
rtl/common/crl_fifo.sv
rtl/common/crl_skid.sv
rtl/common/crl_rr_arb.sv
rtl/common/crl_ffs_pick.sv
rtl/common/crl_ffs.sv
rtl/common/crl_mul32.sv
rtl/common/crl_fork.sv
