rtl/ram/fakeregfile_128x64.v
rtl/ram/fakeregfile_64x64.v
rtl/ram/fakeregfile_32x46.v
