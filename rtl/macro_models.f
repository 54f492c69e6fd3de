rtl/common/macro_models/fakeram7_2048x39.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeregfile_64x64.sv
rtl/common/macro_models/fakeram7_256x256.sv
