+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/dfe/bul_dfe_nco_table.sv
rtl/dfe/bul_dfe.sv
dv/tb/dfe/tb_dfe.sv
