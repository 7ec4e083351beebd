rtl/lib/macros/kls_macro_model_1rw.sv
rtl/lib/macros/kls_macro_model_1r1w.sv
rtl/lib/macros/fakeram7_128x64.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
