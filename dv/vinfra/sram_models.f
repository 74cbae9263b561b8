dv/models/cnm_fault_pkg.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_512x8.sv
dv/models/fakeram_32x46.sv
dv/models/fakeram_256x64.sv
