+incdir+rtl/include
rtl/iocb_error_unit.v
dv/unit/error_unit/tb_error_unit.sv
--top-module tb_error_unit
