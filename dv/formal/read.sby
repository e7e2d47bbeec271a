[tasks]
read

[options]
mode prove
depth 12
timeout 420

[engines]
smtbmc yices

[script]
read_slang -I . --top iocb_formal_read iocb_formal_read.sv iocb_formal_env.sv iocb_formal_read_bind.sv iocb_read_tracker.v iocb_read_tracker_entry.v iocb_read_tracker_report.v iocb_free_list.v iocb_onehot_encoder.v iocb_priority_picker.v iocb_rr_picker.v iocb_ram_1r1w.v iocb_copy_reg.v iocb_read_life_checker.sv iocb_formal_helpers.sv
prep -top iocb_formal_read
# Line data and byte masks are never read by a property, so the RAM bits that
# carry them are mapped to flops and dropped as unused.
flatten
memory_map
opt -full
opt_clean

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_read_tracker.v
../../rtl/iocb_read_tracker_entry.v
../../rtl/iocb_read_tracker_report.v
../../rtl/common/iocb_free_list.v
../../rtl/common/iocb_onehot_encoder.v
../../rtl/common/iocb_priority_picker.v
../../rtl/common/iocb_rr_picker.v
../../rtl/common/iocb_ram_1r1w.v
../../rtl/common/iocb_copy_reg.v
../assert/iocb_read_life_checker.sv
iocb_formal_read.sv
iocb_formal_read_bind.sv
iocb_formal_helpers.sv
iocb_formal_env.sv
