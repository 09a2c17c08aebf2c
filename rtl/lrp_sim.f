-f rtl/lrp.f
rtl/model/fakeram7_2048x39.sv
rtl/model/fakeram7_256x32.sv
rtl/model/fakeregfile_64x64.sv
