dv/common_models/hfh_macro_model_pkg.sv
dv/common_models/hfh_model_ram_sp.sv
dv/common_models/hfh_model_regfile.sv
dv/common_models/fakeram7_256x256.sv
dv/common_models/fakeram7_64x256.sv
dv/common_models/fakeram_256x128.sv
dv/common_models/fakeram_256x64.sv
dv/common_models/fakeram7_2048x39.sv
dv/common_models/fakeregfile_128x64.sv
dv/common_models/fakeregfile_64x64.sv
dv/common_models/fakeregfile_32x46.sv
