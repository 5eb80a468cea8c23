+incdir+rtl/common
+incdir+dv/models
-f rtl/bul_sim.f
dv/tests/common/bul_dv_ifs.sv
dv/tests/common/bul_port_checks.sv
dv/tests/common/bul_tb_harness.sv
dv/models/bul_dv_pkg.sv
dv/tests/top_verify_bits/tb_top_verify_bits.sv
