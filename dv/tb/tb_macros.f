+define+MTN_RAM_MACROS
dv/macros/fakeregfile_64x64.sv
-f dv/tb/tb.f
