rtl/gram/mtn_gram_pkg.sv
rtl/gram/mtn_gram_exp.sv
rtl/gram/mtn_gram_norm.sv
rtl/gram/mtn_gram_queue.sv
rtl/gram/mtn_gram.sv
rtl/gram/mtn_hbuf.sv
