syn/asap7/ram/models/fakeram7_128x64.sv
syn/asap7/ram/models/fakeram7_2048x39.sv
syn/asap7/ram/models/fakeram7_256x256.sv
syn/asap7/ram/models/fakeram7_256x32.sv
syn/asap7/ram/models/fakeram7_64x256.sv
syn/asap7/ram/models/fakeram_256x128.sv
syn/asap7/ram/models/fakeram_256x64.sv
syn/asap7/ram/models/fakeregfile_128x64.sv
syn/asap7/ram/models/fakeregfile_32x46.sv
syn/asap7/ram/models/fakeregfile_64x64.sv
