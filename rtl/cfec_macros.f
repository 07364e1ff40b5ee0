rtl/common/sim/fakeram7_model.v
rtl/common/sim/fakeregfile_model.v
rtl/common/sim/fakeram7_128x64.v
rtl/common/sim/fakeram7_2048x39.v
rtl/common/sim/fakeram7_256x256.v
rtl/common/sim/fakeram7_256x32.v
rtl/common/sim/fakeram7_256x34.v
rtl/common/sim/fakeram7_64x21.v
rtl/common/sim/fakeram7_64x25.v
rtl/common/sim/fakeram7_64x256.v
rtl/common/sim/fakeram7_64x28.v
rtl/common/sim/fakeregfile_128x64.v
rtl/common/sim/fakeregfile_32x46.v
rtl/common/sim/fakeregfile_64x64.v
