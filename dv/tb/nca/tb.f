+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_1p.sv
rtl/acq/bul_nca_reciprocal.sv
rtl/acq/bul_nca_bin_result.sv
rtl/acq/bul_nca.sv
dv/tb/nca/tb_nca.sv
dv/sva/bul_nca_order_check.sv
dv/sva/bul_nca_order_bind.sv
