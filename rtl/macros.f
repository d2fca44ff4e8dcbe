rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_512x8.v
