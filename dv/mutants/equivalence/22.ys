# =============================================================================
# 22.ys
# Product stage drain select reset value, mutant 22
# =============================================================================

# drain_sel_q picks the half of the transpose buffer that a drain write
# reads, and its reset value shows on the write data while the write valid is
# low. Each side is therefore elaborated inside mtn_product_stage_taken, whose
# write port carries data only with its valid.
#
# The transpose control is cut out of the netlist as a region: drain_sel_q
# with everything it reaches, and the drain and fill registers that set it,
# with their next-state logic up to the other registers. The rest is written
# to netlist.il, which must be identical on both sides. The region goes to
# region.il, with the signals it takes from the rest as inputs and those it
# gives back as outputs, and 22_region.ys proves it equal from reset.

read_slang -D SYNTHESIS -I rtl/common rtl/pkg/mtn_pkg.sv rtl/pkg/mtn_round_pkg.sv rtl/common/mtn_fifo.sv rtl/former/mtn_former_pkg.sv rtl/former/mtn_cmac.sv rtl/former/mtn_product_stage.sv dv/mutants/equivalence/mtn_product_stage_taken.sv --top mtn_product_stage_taken
hierarchy -top mtn_product_stage_taken
proc
flatten

# Transpose buffer in registers, with the drain reads sharing one port
memory_dff
opt_clean
memory_share
memory_collect
memory_map
opt_clean
setattr -unset src
setattr -mod -unset src

# Region
select -set reached c:$driver$u_stage.drain_sel_q %co*
select -assert-min 1 @reached
select -assert-none @reached o:* %i w:coef_write_o %d
select -set control c:$driver$u_stage.drain_valid_q c:$driver$u_stage.drain_layer_q c:$driver$u_stage.fill_sel_q
select -assert-count 3 @control
select -set region @reached @control %ci1 %u %ci*:-$dff,$aldff,$mem_v2
select -assert-none @region t:$mem_v2 %i
design -save full

# Rest
delete @region c:* %i
write_rtlil netlist.il

# Region alone
design -load full
select -set returned @region @reached %d c:* %i %co1 w:* %i
delete c:* @region %d
delete -output o:* w:coef_write_o w:coef_write_valid_o %u %d
expose @returned
setundef -undriven -expose
opt_clean
write_rtlil region.il
