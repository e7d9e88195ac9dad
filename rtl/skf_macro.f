syn/fakeregfile_64x64.sv
-f rtl/skf.f
