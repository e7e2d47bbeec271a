function automatic iocb_test select_test(string name, iocb_env env);
  case (name)
    "smoke": begin iocb_test_smoke test = new(env); return test; end
    "random": begin iocb_test_random test = new(env); return test; end
    "random_shared": begin iocb_test_random_shared test = new(env); return test; end
    "errors_local": begin iocb_test_errors_local test = new(env); return test; end
    "errors_fabric": begin iocb_test_errors_fabric test = new(env); return test; end
    "reset": begin iocb_test_reset test = new(env); return test; end
    "snoop_next_write": begin iocb_test_snoop_next_write test = new(env); return test; end
    "reverse_grants": begin iocb_test_reverse_grants test = new(env); return test; end
    "partial_after_full": begin iocb_test_partial_after_full test = new(env); return test; end
    "retry_oldest": begin iocb_test_retry_oldest test = new(env); return test; end
    "poison_mid_burst": begin iocb_test_poison_mid_burst test = new(env); return test; end
    "observers": begin iocb_test_observers test = new(env); return test; end
    "write_bandwidth": begin iocb_test_write_bandwidth test = new(env); return test; end
    "read_bandwidth": begin iocb_test_read_bandwidth test = new(env); return test; end
    "read_latency": begin iocb_test_read_latency test = new(env); return test; end
    "home_snoop": begin iocb_test_home_snoop test = new(env); return test; end
    "home_observe": begin iocb_test_home_observe test = new(env); return test; end
    "home_multi": begin iocb_test_home_multi test = new(env); return test; end
    "no_snoop_rate": begin iocb_test_no_snoop_rate test = new(env); return test; end
    "unaligned_rate": begin iocb_test_unaligned_rate test = new(env); return test; end
    "periph_error_count": begin iocb_test_periph_error_count test = new(env); return test; end
    "periph_store_forward": begin iocb_test_periph_store_forward test = new(env); return test; end
    "periph_maintenance": begin iocb_test_periph_maintenance test = new(env); return test; end
    "periph_maintenance_device": begin iocb_test_periph_maintenance_device test = new(env); return test; end
    "periph_device": begin iocb_test_periph_device test = new(env); return test; end
    "periph_regions": begin iocb_test_periph_regions test = new(env); return test; end
    "periph_barriers": begin iocb_test_periph_barriers test = new(env); return test; end
    "periph_timeouts": begin iocb_test_periph_timeouts test = new(env); return test; end
    "periph_registers": begin iocb_test_periph_registers test = new(env); return test; end
    "periph_error_log": begin iocb_test_periph_error_log test = new(env); return test; end
    "periph_link": begin iocb_test_periph_link test = new(env); return test; end
    "periph_reset": begin iocb_test_periph_reset test = new(env); return test; end
    "litmus": begin iocb_test_litmus test = new(env); return test; end
    "litmus_share": begin iocb_test_litmus_share test = new(env); return test; end
    "order_cpu_writers": begin iocb_test_order_cpu_writers test = new(env); return test; end
    "order_held_snoops": begin iocb_test_order_held_snoops test = new(env); return test; end
    "read_replay": begin iocb_test_read_replay test = new(env); return test; end
    "read_resend": begin iocb_test_read_resend test = new(env); return test; end
    "read_timeout": begin iocb_test_read_timeout test = new(env); return test; end
    "read_poison_ctrl": begin iocb_test_read_poison_ctrl test = new(env); return test; end
    "read_order": begin iocb_test_read_order test = new(env); return test; end
    "case_r1": begin iocb_test_case_r1 test = new(env); return test; end
    "case_r7": begin iocb_test_case_r7 test = new(env, 0); return test; end
    "case_p1": begin iocb_test_case_p1 test = new(env); return test; end
    "case_p6": begin iocb_test_case_r7 test = new(env, 1); return test; end
    "case_p10": begin iocb_test_case_held_snoops test = new(env, 7); return test; end
    "case_p12": begin iocb_test_case_p12 test = new(env); return test; end
    "case_s3": begin iocb_test_case_s3 test = new(env); return test; end
    "case_s5": begin iocb_test_case_s5 test = new(env); return test; end
    "case_s6": begin iocb_test_case_held_snoops test = new(env, 9); return test; end
    "error_registers": begin iocb_test_error_registers test = new(env); return test; end
    default: return null;
  endcase
endfunction
