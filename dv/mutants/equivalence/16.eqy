# =============================================================================
# 16.eqy
# Cholesky scale context reset value, mutant 16
# =============================================================================

# scale_ctx_q is left unmatched because its reset and clear values differ.
# It is read only while scale_q is set, which loads it in the same cycle.

[options]

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/mtn_pkg.sv rtl/pkg/mtn_lut_pkg.sv rtl/cholesky/mtn_chol_pkg.sv rtl/cholesky/mtn_chol_root.sv rtl/cholesky/mtn_cholesky.sv --top mtn_cholesky
hierarchy -top mtn_cholesky
proc
flatten
memory -nomap
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/mtn_pkg.sv rtl/pkg/mtn_lut_pkg.sv rtl/cholesky/mtn_chol_pkg.sv rtl/cholesky/mtn_chol_root.sv build/equiv/16/rtl/cholesky/mtn_cholesky.sv --top mtn_cholesky
hierarchy -top mtn_cholesky
proc
flatten
memory -nomap
memory_map
opt_clean

[match *]
gold-nomatch scale_ctx_q

[strategy sat]
use sat
depth 3
