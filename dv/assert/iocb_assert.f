dv/assert/iocb_skid_buffer_checker.sv
dv/assert/iocb_fifo_checker.sv
dv/assert/iocb_ram_1r1w_checker.sv
dv/assert/iocb_common_bind.sv
dv/assert/iocb_axi_front_checker.sv
