syn/models/ICGx1_ASAP7_75t_R.sv
syn/models/chb_model_fakeram.sv
syn/models/chb_model_fakeregfile.sv
syn/models/fakeram7_128x64.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram_256x128.sv
syn/models/fakeram_256x64.sv
syn/models/fakeram_512x8.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
