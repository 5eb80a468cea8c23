# Equivalence of the DFE with the inner I tap pair reset to all ones
#
# The two designs are matched by name. The inner I tap pair and the pair
# valid flag are left unmatched, so that the partition of the weighting stage
# holds both copies of them and proves by induction that the pair is only
# read in the clock after fire_q has written it.

[options]
splitnets on

[gold]
read_slang -D BUL_SYNTH -I @GOLD@/rtl/common @GOLD@/rtl/pkg/bul_pkg.sv @GOLD@/rtl/dfe/bul_dfe.sv @GOLD@/rtl/dfe/bul_dfe_nco_table.sv @GOLD@/rtl/dfe/bul_dfe_blanker.sv @GOLD@/rtl/dfe/bul_dfe_agc.sv @GOLD@/rtl/dfe/bul_dfe_notch.sv @GOLD@/rtl/dfe/bul_dfe_cordic.sv --top bul_dfe
prep -top bul_dfe
memory_map
flatten
async2sync

[gate]
read_slang -D BUL_SYNTH -I @GATE@/rtl/common @GATE@/rtl/pkg/bul_pkg.sv @GATE@/rtl/dfe/bul_dfe.sv @GATE@/rtl/dfe/bul_dfe_nco_table.sv @GATE@/rtl/dfe/bul_dfe_blanker.sv @GATE@/rtl/dfe/bul_dfe_agc.sv @GATE@/rtl/dfe/bul_dfe_notch.sv @GATE@/rtl/dfe/bul_dfe_cordic.sv --top bul_dfe
prep -top bul_dfe
memory_map
flatten
async2sync

[match bul_dfe]
gold-nomatch pair_inner_i_q[]
gold-nomatch pair_valid_q

[strategy sat]
use sat
depth 5
