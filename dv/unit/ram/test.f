dv/unit/ram/tb_ram.sv
rtl/common/gv_ram_1r1w.v
rtl/common/gv_ram_1p.v
dv/gls/fakeram_32x46.v
dv/gls/fakeram7_64x28.v
dv/gls/fakeram7_128x64.v
dv/gls/fakeram_256x64.v
dv/gls/fakeregfile_32x46.v
dv/gls/fakeregfile_64x64.v
dv/gls/fakeregfile_128x64.v
