+incdir+rtl/include
rtl/common/iocb_skid_buffer.v
rtl/common/iocb_fifo.v
rtl/common/iocb_rr_arbiter.v
rtl/common/iocb_priority_picker.v
rtl/common/iocb_rr_picker.v
rtl/common/iocb_popcount.v
rtl/common/iocb_onehot_encoder.v
rtl/common/iocb_copy_reg.v
rtl/common/iocb_free_list.v
rtl/common/asap7/iocb_ram_1r1w.v
rtl/iocb_addr_map.v
rtl/iocb_apb_regs.v
rtl/iocb_axi_front.v
rtl/iocb_axi_front_split.v
rtl/iocb_axi_front_wdata.v
rtl/iocb_error_unit.v
rtl/iocb_fabric_port.v
rtl/iocb_fabric_port_credits.v
rtl/iocb_fabric_port_dispatch.v
rtl/iocb_fabric_port_pending.v
rtl/iocb_fabric_port_retry.v
rtl/iocb_maint_atomic.v
rtl/iocb_order_table.v
rtl/iocb_order_table_read_entry.v
rtl/iocb_order_table_reads.v
rtl/iocb_order_table_rows.v
rtl/iocb_order_table_heads.v
rtl/iocb_order_table_write_entry.v
rtl/iocb_read_tracker.v
rtl/iocb_read_tracker_entry.v
rtl/iocb_read_tracker_report.v
rtl/iocb_read_tracker_probe.v
rtl/iocb_resp_rob.v
rtl/iocb_resp_rob_bresp.v
rtl/iocb_resp_rob_rbeat.v
rtl/iocb_resp_rob_rlist.v
rtl/iocb_snoop_engine.v
rtl/iocb_write_tracker.v
rtl/iocb_write_tracker_commit.v
rtl/iocb_write_tracker_entry.v
rtl/iocb_write_tracker_report.v
rtl/iocb_write_tracker_request.v
rtl/iocb_write_tracker_probe.v
rtl/iocb_write_tracker_writeback.v
rtl/iocb_write_tracker_ack.v
rtl/iocb_write_tracker_select.v
rtl/iocb_top.v
