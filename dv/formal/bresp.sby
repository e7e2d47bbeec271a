[tasks]
bresp

[options]
mode prove
depth 6
timeout 420

[engines]
smtbmc yices

[script]
read_slang -I . --top iocb_formal_bresp iocb_formal_bresp.sv iocb_formal_env.sv iocb_formal_bresp_bind.sv iocb_resp_rob_bresp.v iocb_free_list.v iocb_rr_arbiter.v iocb_onehot_encoder.v iocb_priority_picker.v iocb_bresp_checker.sv iocb_formal_helpers.sv
prep -top iocb_formal_bresp

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_resp_rob_bresp.v
../../rtl/common/iocb_free_list.v
../../rtl/common/iocb_rr_arbiter.v
../../rtl/common/iocb_onehot_encoder.v
../../rtl/common/iocb_priority_picker.v
../assert/iocb_bresp_checker.sv
iocb_formal_bresp.sv
iocb_formal_bresp_bind.sv
iocb_formal_helpers.sv
iocb_formal_env.sv
