rtl/common/macro_models/fakeram7_256x256.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeregfile_128x64.sv
