+define+MTN_RAM_MACROS
dv/macros/fakeregfile_64x64.sv
-f rtl/soft_mapper/soft_mapper_lint.f
dv/unit/soft_mapper/tb_soft_mapper.sv
