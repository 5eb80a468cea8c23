+incdir+rtl/common
+incdir+dv/models
rtl/pkg/bul_pkg.sv
rtl/acq/bul_search_replica.sv
dv/tb/search_replica/tb_search_replica.sv
