+define+SYNTHESIS
-f dv/unit/infra/tb.f
dv/models/cm_model_fakeram.sv
dv/models/cm_model_fakeregfile.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
