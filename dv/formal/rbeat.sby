[tasks]
rbeat

[options]
mode prove
depth 6
timeout 420

[engines]
smtbmc yices

[script]
read_slang -I . --top iocb_formal_rbeat iocb_formal_rbeat.sv iocb_formal_env.sv iocb_formal_rbeat_bind.sv iocb_resp_rob_rbeat.v iocb_fifo.v iocb_rbeat_checker.sv iocb_formal_helpers.sv
prep -top iocb_formal_rbeat

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_resp_rob_rbeat.v
../../rtl/common/iocb_fifo.v
../assert/iocb_rbeat_checker.sv
iocb_formal_rbeat.sv
iocb_formal_rbeat_bind.sv
iocb_formal_env.sv
iocb_formal_helpers.sv
