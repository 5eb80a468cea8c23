+incdir+rtl/common
+incdir+dv/models
rtl/pkg/bul_pkg.sv
dv/tests/common/bul_dv_ifs.sv
dv/models/bul_dv_pkg.sv
dv/tests/model_selftest/tb_model_selftest.sv
