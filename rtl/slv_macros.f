sim/fakeram7_256x256.v
sim/fakeregfile_128x64.v
