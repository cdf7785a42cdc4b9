rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/skd_macro_model_1r1w.v
rtl/macros/skd_macro_model_1rw.v
