dv/assert/iocb_skid_buffer_checker.sv
dv/assert/iocb_fifo_checker.sv
dv/assert/iocb_ram_1r1w_checker.sv
dv/assert/iocb_common_bind.sv
dv/assert/iocb_axi_front_checker.sv
dv/assert/iocb_addr_map_checker.sv
dv/assert/iocb_apb_regs_checker.sv
dv/assert/iocb_error_unit_checker.sv
dv/assert/iocb_maint_atomic_checker.sv
dv/assert/iocb_order_table_checker.sv
dv/assert/iocb_order_entry_checker.sv
dv/assert/iocb_fabric_port_checker.sv
dv/assert/iocb_write_tracker_checker.sv
dv/assert/iocb_snoop_engine_checker.sv
dv/assert/iocb_read_tracker_checker.sv
dv/assert/iocb_read_tracker_entry_checker.sv
dv/assert/iocb_probe_checker.sv
dv/assert/iocb_resp_rob_checker.sv
dv/assert/iocb_atomic_checker.sv
dv/assert/iocb_cover_entries.sv
dv/assert/iocb_credit_checker.sv
dv/assert/iocb_snoop_count_checker.sv
dv/assert/iocb_snoop_bind.sv
dv/assert/iocb_snoop_answer_checker.sv
dv/assert/iocb_ownership_checker.sv
dv/assert/iocb_ownership_sva.sv
dv/assert/iocb_read_life_checker.sv
dv/assert/iocb_read_life_sva.sv
dv/assert/iocb_commit_select_checker.sv
dv/assert/iocb_commit_order_checker.sv
dv/assert/iocb_read_order_checker.sv
dv/assert/iocb_stamp_window_checker.sv
dv/assert/iocb_bresp_checker.sv
dv/assert/iocb_rbeat_checker.sv
