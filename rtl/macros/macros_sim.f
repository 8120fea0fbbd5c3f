fakeregfile_64x64.v
fakeregfile_128x64.v
