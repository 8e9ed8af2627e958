rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
rtl/cholesky/mtn_cholesky.sv
