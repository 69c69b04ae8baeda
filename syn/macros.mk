# Memory macros of the platform that the RAM wrappers instantiate
RAM_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
              fakeram_32x46 fakeram7_64x28 fakeram7_128x64 fakeram_256x64
