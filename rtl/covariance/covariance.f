rtl/covariance/mtn_cov_pkg.sv
rtl/covariance/mtn_cov_rbuf.sv
rtl/covariance/mtn_cov_attempt.sv
rtl/covariance/mtn_cov_store.sv
rtl/covariance/mtn_cov_lane.sv
rtl/covariance/mtn_cov_linv.sv
rtl/covariance/mtn_covariance.sv
