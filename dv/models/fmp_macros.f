dv/models/fakeram7_256x32.v
