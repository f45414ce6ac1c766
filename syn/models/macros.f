syn/models/fakeram_256x64.v
syn/models/fakeram7_256x32.v
syn/models/fakeram7_256x34.v
syn/models/fakeram7_128x64.v
syn/models/fakeram7_2048x39.v
syn/models/fakeram_32x46.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
