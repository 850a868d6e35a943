rtl/models/mo_model_ram_sp.sv
rtl/models/mo_model_ram_2p.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram_256x128.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x34.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeregfile_32x46.sv
