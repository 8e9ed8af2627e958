rtl/registers/mtn_regs_pkg.sv
rtl/registers/mtn_template_bank.sv
rtl/registers/mtn_registers.sv
