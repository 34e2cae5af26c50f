rtl/common/blackbox/fakeram7_128x64.v
rtl/common/blackbox/fakeram7_2048x39.v
rtl/common/blackbox/fakeram7_256x256.v
rtl/common/blackbox/fakeram7_256x32.v
rtl/common/blackbox/fakeram7_256x34.v
rtl/common/blackbox/fakeregfile_128x64.v
rtl/common/blackbox/fakeregfile_32x46.v
rtl/common/blackbox/fakeregfile_64x64.v
