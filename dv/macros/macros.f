lhn_macro_1p_model.sv
lhn_macro_1r1w_model.sv
fakeram7_256x256.sv
fakeram7_64x256.sv
fakeram7_64x28.sv
fakeram7_64x25.sv
fakeram7_64x21.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
