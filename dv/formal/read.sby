[tasks]
read
progress progress_files
progress_bmc progress_files

[options]
read: mode prove
read: depth 12
progress: mode prove
progress: depth 29
progress_bmc: mode bmc
progress_bmc: depth 40
timeout 420

[engines]
smtbmc yices

[script]
read: read_slang -I . --top iocb_formal_read iocb_formal_read.sv iocb_formal_env.sv iocb_formal_read_bind.sv iocb_read_tracker.v iocb_read_tracker_entry.v iocb_read_tracker_report.v iocb_read_tracker_probe.v iocb_free_list.v iocb_onehot_encoder.v iocb_priority_picker.v iocb_rr_picker.v iocb_ram_1r1w.v iocb_copy_reg.v iocb_read_life_checker.sv iocb_formal_helpers.sv
progress_files: read_slang -I . --top iocb_formal_read iocb_formal_read.sv iocb_formal_env.sv iocb_formal_read_bind.sv iocb_read_tracker.v iocb_read_tracker_entry.v iocb_read_tracker_report.v iocb_read_tracker_probe.v iocb_free_list.v iocb_onehot_encoder.v iocb_priority_picker.v iocb_rr_picker.v iocb_ram_1r1w.v iocb_copy_reg.v iocb_read_life_checker.sv iocb_formal_helpers.sv iocb_formal_read_progress.sv iocb_formal_read_progress_bind.sv
prep -top iocb_formal_read
# Line data and byte masks are never read by a property, so the RAM bits that
# carry them are mapped to flops and dropped as unused.
flatten
memory_map
opt -full
opt_clean
# The progress task assumes what the read task proves, and proves its own
# property and helpers.
progress_files: chformal -assert2assume t:$check n:*read_freed_in_time* %d n:*u_read_progress_helpers* %d

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_read_tracker.v
../../rtl/iocb_read_tracker_entry.v
../../rtl/iocb_read_tracker_report.v
../../rtl/iocb_read_tracker_probe.v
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
iocb_formal_read_progress.sv
iocb_formal_read_progress_bind.sv
