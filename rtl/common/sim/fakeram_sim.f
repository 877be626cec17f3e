rtl/common/sim/fakeram7_2048x39.v
rtl/common/sim/fakeram7_256x256.v
rtl/common/sim/fakeram_256x128.v
rtl/common/sim/fakeram7_64x256.v
rtl/common/sim/fakeram7_256x32.v
