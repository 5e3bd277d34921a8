rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x256.v
rtl/sim/fakeregfile_64x64.v
