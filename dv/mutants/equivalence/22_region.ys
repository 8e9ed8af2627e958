# =============================================================================
# 22_region.ys
# Transpose control region of mutant 22 from reset
# =============================================================================

# Both regions take the same inputs. The base case starts with reset
# asserted, and the induction step, which starts anywhere, closes at a
# length of 8 because a drain lasts at most 8 cycles after the block that
# loads drain_sel_q.

read_rtlil gold/region.il
rename mtn_product_stage_taken gold
read_rtlil gate/region.il
rename mtn_product_stage_taken gate
async2sync
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -tempinduct -prove-asserts -set-at 1 in_rst_ni 0 -maxsteps 16 miter
