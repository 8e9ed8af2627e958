# =============================================================================
# 39.prove.ys
# Mutant 39 compared from reset
# =============================================================================

# Both sides come from the same elaboration, so their cells carry the same
# names and every cell is matched by name, internal ones included. The flop
# of pivot_valid_q and the driver of pivot_check are renamed apart on each
# side, so pivot_check is the one signal left to prove. The reset is taken
# at the clock edges, and flops without a reset start equal on both sides.

read_rtlil gold/netlist.il
rename mtn_covariance gold
read_rtlil gate/netlist.il
rename mtn_covariance gate

# Pivot check kept apart
cd gold
rename pivot_valid_q gold_pivot_valid_q
rename $driver$pivot_valid_q gold_pivot_valid_flop
rename -enumerate -pattern gold_pivot_check_% w:pivot_check %ci1 w:pivot_check %d
cd gate
rename pivot_valid_q gate_pivot_valid_q
rename $driver$pivot_valid_q gate_pivot_valid_flop
rename -enumerate -pattern gate_pivot_check_% w:pivot_check %ci1 w:pivot_check %d
cd ..

# Matched sides
equiv_make -inames gold gate equiv
hierarchy -top equiv
async2sync
opt_clean
equiv_status
design -save step

# Base case, any cycle with the reset asserted
add -wire reset_never 1
connect -set reset_never 1'0
add -assume reset_never -if rst_ni
equiv_simple -seq 0 -set-assumes
equiv_status -assert

# Step, one cycle back from any state
design -load step
equiv_simple -seq 1
equiv_status -assert
