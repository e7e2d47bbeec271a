--top-module tb_ram
rtl/common/iocb_ram_1r1w.v
dv/unit/ram/tb_ram_shape.sv
dv/unit/ram/tb_ram.sv
