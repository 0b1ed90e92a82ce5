# ASAP7 macro shapes that the RAM wrapper can select

PLW_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
