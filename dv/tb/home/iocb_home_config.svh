class home_config;
  int homes = 1;
  int home_table[16];                   // HOME_TABLE as the test programs it
  int snoop_depth = 8;                  // SNOOP_DEPTH of the build

  // LATENCY IN CYCLES
  int own_latency_min = 20;
  int own_latency_max = 40;
  int mem_latency_min = 20;
  int mem_latency_max = 40;
  int atomic_latency_min = 20;          // ATOMIC arrival to the operation, before waiting for CPUs
  int atomic_latency_max = 40;
  int cpu_latency_min = 2;
  int cpu_latency_max = 8;
  int steal_hold_min = 1;
  int steal_hold_max = 20;
  int link_delay_min = 1;
  int link_delay_max = 6;
  int credit_grant_delay_min = 4;
  int credit_grant_delay_max = 40;
  int credit_return_delay_min = 1;
  int credit_return_delay_max = 4;
  int data_credit_delay_min = 0;        // outbound data credits only, 0 keeps the delay above
  int data_credit_delay_max = 0;
  int slow_lines[bit [41:0]];           // extra ownership and memory latency per line

  // STALLS
  // Each cycle, a channel that is not stalled starts a stall with the given
  // chance. Credit stalls hold back the home's credit pulses to the bridge,
  // and send stalls hold back its snoops, responses and data messages.
  int credit_stall_percent = 0;
  int credit_stall_min = 10;
  int credit_stall_max = 100;
  int send_stall_percent = 0;
  int send_stall_min = 5;
  int send_stall_max = 60;

  // CREDITS GIVEN AT LINK UP
  int rreq_credits = 16;
  int wreq_credits = 16;
  int dat_credits = 16;
  int rsp_credits = 16;

  // RETRY AND GRANT ORDER
  int retry_percent = 0;
  int early_grant_percent = 0;          // RETRY answers whose CREDIT_GRANT goes out ahead of them
  bit retry_oldest_write = 0;           // RETRY the oldest write request while younger ones wait
  int reverse_grants = 0;               // batch size, 0 turns the mode off
  int reverse_flush_cycles = 200;       // a short batch is answered after this many quiet cycles
  int share_snoop_percent = 50;         // CPU reads of a bridge-owned line that snoop with SNP_SHARE
  int atomic_snoop_percent = 0;         // atomics that first invalidate the bridge as a sharer

  bit track_occupancy = 0;              // keep the peak count of open write and read transactions

  // ERROR INJECTION
  bit [1:0] grant_error[bit [41:0]];
  bit [1:0] read_error[bit [41:0]];
  bit [1:0] completion_error[bit [41:0]];
  bit       read_poison[bit [41:0]];
  bit [1:0] atomic_error[bit [41:0]];
  bit       atomic_poison[bit [41:0]];

  function new();
    foreach (home_table[index]) home_table[index] = 0;
  endfunction

  // Entry i resets to i mod HOMES, as the bridge does.
  function void set_homes(int count);
    homes = count;
    foreach (home_table[index]) home_table[index] = index % count;
  endfunction

  function void set_home_entry(int index, int home);
    home_table[index] = home;
  endfunction

  function int home_of(bit [41:0] line);
    bit [3:0] fold = '0;
    for (int slice = 0; slice < 42; slice += 4) fold ^= 4'(line >> slice);
    return home_table[fold];
  endfunction

  function void set_grant_error(bit [41:0] line, bit [1:0] code);
    grant_error[line] = code;
  endfunction

  function void set_read_error(bit [41:0] line, bit [1:0] code);
    read_error[line] = code;
  endfunction

  function void set_completion_error(bit [41:0] line, bit [1:0] code);
    completion_error[line] = code;
  endfunction

  function void set_read_poison(bit [41:0] line);
    read_poison[line] = 1;
  endfunction

  function void set_atomic_error(bit [41:0] line, bit [1:0] code);
    atomic_error[line] = code;
  endfunction

  function void set_atomic_poison(bit [41:0] line);
    atomic_poison[line] = 1;
  endfunction

  function int line_delay(bit [41:0] line);
    return slow_lines.exists(line) ? slow_lines[line] : 0;
  endfunction

  static function int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low, 0));
  endfunction
endclass
