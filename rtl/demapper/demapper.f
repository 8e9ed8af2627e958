rtl/demapper/mtn_demap_pkg.sv
rtl/demapper/mtn_recip.sv
rtl/demapper/mtn_gain_sums.sv
rtl/demapper/mtn_sinr_lane.sv
rtl/demapper/mtn_report.sv
rtl/demapper/mtn_sinr.sv
rtl/demapper/mtn_llr.sv
rtl/demapper/mtn_llr_packer.sv
rtl/demapper/mtn_demapper.sv
