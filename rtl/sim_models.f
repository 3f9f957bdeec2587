rtl/macro_models/fakeregfile_32x46.sv
rtl/macro_models/fakeregfile_64x64.sv
rtl/macro_models/fakeregfile_128x64.sv
