fakeram7_128x64.v
fakeram7_2048x39.v
fakeram7_256x256.v
fakeram7_256x32.v
fakeram7_64x256.v
fakeram_256x128.v
fakeram_256x64.v
fakeram_512x8.v
fakeregfile_128x64.v
fakeregfile_32x46.v
fakeregfile_64x64.v
tkd_fakeram_model.v
tkd_fakeregfile_model.v
