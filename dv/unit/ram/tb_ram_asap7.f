--top-module tb_ram
rtl/common/asap7/iocb_ram_1r1w.v
rtl/common/asap7/fakeregfile_128x64.v
rtl/common/asap7/fakeregfile_64x64.v
dv/unit/ram/tb_ram_shape.sv
dv/unit/ram/tb_ram.sv
