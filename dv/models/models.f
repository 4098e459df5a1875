dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
