rtl/crl_pkg.sv
rtl/common/crl_ffs_pick.sv
rtl/common/crl_ffs.sv
dv/unit/common/tb_crl_ffs.sv
