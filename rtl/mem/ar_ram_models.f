rtl/mem/ar_fakeram7_2048x39.sv
rtl/mem/ar_fakeram7_256x256.sv
rtl/mem/ar_fakeram_256x128.sv
rtl/mem/ar_fakeram_256x64.sv
rtl/mem/ar_fakeram_512x8.sv
rtl/mem/ar_fakeram_32x46.sv
rtl/mem/ar_fakeram7_64x21.sv
rtl/mem/ar_fakeregfile_128x64.sv
rtl/mem/ar_fakeregfile_64x64.sv
rtl/mem/ar_fakeregfile_32x46.sv
