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
    "litmus": begin iocb_test_litmus test = new(env); return test; end
    "litmus_share": begin iocb_test_litmus_share test = new(env); return test; end
    "order_cpu_writers": begin iocb_test_order_cpu_writers test = new(env); return test; end
    "order_held_snoops": begin iocb_test_order_held_snoops test = new(env); return test; end
    default: return null;
  endcase
endfunction
