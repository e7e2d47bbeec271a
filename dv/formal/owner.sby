[tasks]
owner owner_files
owner_bmc owner_files
progress progress_files
progress_bmc progress_files

[options]
owner: mode prove
owner: depth 12
owner_bmc: mode bmc
owner_bmc: depth 18
progress: mode prove
progress: depth 15
progress_bmc: mode bmc
progress_bmc: depth 24
timeout 600

[engines]
smtbmc yices

[script]
owner_files: read_slang -I . --top iocb_formal_owner iocb_formal_owner.sv iocb_formal_env.sv iocb_formal_owner_bind.sv iocb_write_tracker.v iocb_write_tracker_ack.v iocb_write_tracker_commit.v iocb_write_tracker_entry.v iocb_write_tracker_report.v iocb_write_tracker_request.v iocb_write_tracker_probe.v iocb_write_tracker_select.v iocb_write_tracker_writeback.v iocb_snoop_engine.v iocb_fifo.v iocb_free_list.v iocb_onehot_encoder.v iocb_popcount.v iocb_priority_picker.v iocb_rr_picker.v iocb_ram_1r1w.v iocb_copy_reg.v iocb_ownership_checker.sv iocb_formal_helpers.sv
progress_files: read_slang -I . --top iocb_formal_owner iocb_formal_owner.sv iocb_formal_env.sv iocb_formal_owner_bind.sv iocb_write_tracker.v iocb_write_tracker_ack.v iocb_write_tracker_commit.v iocb_write_tracker_entry.v iocb_write_tracker_report.v iocb_write_tracker_request.v iocb_write_tracker_probe.v iocb_write_tracker_select.v iocb_write_tracker_writeback.v iocb_snoop_engine.v iocb_fifo.v iocb_free_list.v iocb_onehot_encoder.v iocb_popcount.v iocb_priority_picker.v iocb_rr_picker.v iocb_ram_1r1w.v iocb_copy_reg.v iocb_ownership_checker.sv iocb_formal_helpers.sv iocb_formal_owner_progress.sv iocb_formal_owner_progress_bind.sv
prep -top iocb_formal_owner
# Line data is never read by a property, so the RAM and queue bits that carry
# it are mapped to flops and dropped as unused.
flatten
memory_map
opt -full
opt_clean
# The progress task assumes what the owner task proves, and proves its own
# properties and helpers.
progress_files: chformal -assert2assume t:$check n:*u_owner_progress_checker* %d n:*u_owner_progress_helpers* %d

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_write_tracker.v
../../rtl/iocb_write_tracker_ack.v
../../rtl/iocb_write_tracker_commit.v
../../rtl/iocb_write_tracker_entry.v
../../rtl/iocb_write_tracker_report.v
../../rtl/iocb_write_tracker_request.v
../../rtl/iocb_write_tracker_probe.v
../../rtl/iocb_write_tracker_select.v
../../rtl/iocb_write_tracker_writeback.v
../../rtl/iocb_snoop_engine.v
../../rtl/common/iocb_fifo.v
../../rtl/common/iocb_free_list.v
../../rtl/common/iocb_onehot_encoder.v
../../rtl/common/iocb_popcount.v
../../rtl/common/iocb_priority_picker.v
../../rtl/common/iocb_rr_picker.v
../../rtl/common/iocb_ram_1r1w.v
../../rtl/common/iocb_copy_reg.v
../assert/iocb_ownership_checker.sv
iocb_formal_owner.sv
iocb_formal_owner_bind.sv
iocb_formal_helpers.sv
iocb_formal_env.sv
iocb_formal_owner_progress.sv
iocb_formal_owner_progress_bind.sv
