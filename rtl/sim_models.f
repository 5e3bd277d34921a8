rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x256.v
