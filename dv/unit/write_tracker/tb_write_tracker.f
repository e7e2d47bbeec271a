+incdir+rtl/include
+incdir+dv/unit/write_tracker
rtl/common/iocb_fifo.v
rtl/common/iocb_priority_picker.v
rtl/common/iocb_rr_picker.v
rtl/common/iocb_popcount.v
rtl/common/iocb_onehot_encoder.v
rtl/common/iocb_free_list.v
rtl/common/iocb_ram_1r1w.v
rtl/common/iocb_copy_reg.v
rtl/iocb_write_tracker_entry.v
rtl/iocb_write_tracker_report.v
rtl/iocb_write_tracker_request.v
rtl/iocb_write_tracker_probe.v
rtl/iocb_write_tracker_commit.v
rtl/iocb_write_tracker_writeback.v
rtl/iocb_write_tracker_ack.v
rtl/iocb_write_tracker_select.v
rtl/iocb_write_tracker.v
dv/unit/write_tracker/tb_write_tracker.sv
