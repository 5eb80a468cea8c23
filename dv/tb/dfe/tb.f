+incdir+rtl/common
+incdir+dv/tb/dfe
rtl/pkg/bul_pkg.sv
rtl/dfe/bul_dfe_nco_table.sv
rtl/dfe/bul_dfe_blanker.sv
rtl/dfe/bul_dfe_agc.sv
rtl/dfe/bul_dfe_cordic.sv
rtl/dfe/bul_dfe_notch.sv
rtl/dfe/bul_dfe.sv
dv/tb/dfe/tb_dfe.sv
