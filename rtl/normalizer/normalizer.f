rtl/normalizer/mtn_norm_pkg.sv
rtl/normalizer/mtn_norm_scale.sv
rtl/normalizer/mtn_norm_samples.sv
rtl/normalizer/mtn_normalizer.sv
