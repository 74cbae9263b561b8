dv/models/cnm_fault_pkg.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/models/fakeram_512x8.sv
dv/models/fakeram_32x46.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeregfile_32x46.sv
dv/models/cnm_efuse_model.sv
