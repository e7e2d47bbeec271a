dv/tb/iocb_fabric_if.sv
dv/assert/iocb_fabric_checker.sv
