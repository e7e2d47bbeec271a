module tb_order_table #(
    parameter ID_WIDTH = 4,
    parameter WRITE_TRACKERS = 8,
    parameter READ_TRACKERS = 8
);

  import tb_order_table_pkg::*;

  `include "iocb_defs.vh"

  localparam ADDR_WIDTH = 48;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam B_BURSTS = 16;
  localparam R_BURSTS = 32;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam int IDS = 1 << ID_WIDTH;
  localparam longint STALL_LIMIT = 3000;  // cycles without progress that count as a hang
  localparam int MAX_ERRORS = 20;
  localparam longint LINE_A = 'h100;
  localparam longint LINE_B = 'h101;
  localparam longint LINE_C = 'h102;
  localparam longint LINE_D = 'h103;
  localparam longint LINE_E = 'h104;
  localparam longint LINE_POOL = 'h2000;  // random traffic lines start here

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic s_wline_valid;
  logic s_wline_ready;
  logic [ID_WIDTH-1:0] s_wline_id;
  logic [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  logic s_wline_relaxed;
  logic s_wline_ido;
  logic s_wline_poison;
  logic s_wline_nosnoop;
  logic [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  logic [R_INDEX_WIDTH-1:0] s_wline_rbidx;
  logic [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  logic [LINE_ADDR_WIDTH-1:0] s_wline_line;
  logic [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  logic [B_INDEX_WIDTH-1:0] s_wline_bidx;
  logic [WT_INDEX_WIDTH-1:0] s_wline_index;
  logic s_rline_valid;
  logic s_rline_ready;
  logic [ID_WIDTH-1:0] s_rline_id;
  logic [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  logic s_rline_relaxed;
  logic s_rline_ido;
  logic s_rline_nosnoop;
  logic [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  logic [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  logic [LINE_ADDR_WIDTH-1:0] s_rline_line;
  logic [IOCB_LINE_BYTES-1:0] s_rline_mask;
  logic [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  logic [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  logic [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  logic wt_free_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_free_index;
  logic wt_alloc_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  logic [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  logic [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  logic [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  logic wt_alloc_nosnoop;
  logic wt_alloc_poison;
  logic [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  logic [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  logic bar_alloc_valid;
  logic [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  logic bar_bdone_valid;
  logic rt_free_valid;
  logic [RT_INDEX_WIDTH-1:0] rt_free_index;
  logic rt_alloc_valid;
  logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  logic [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  logic [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  logic [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  logic rt_alloc_nosnoop;
  logic rt_alloc_relaxed;
  logic [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  logic [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  logic [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  logic [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  logic [WRITE_TRACKERS-1:0] wt_busy;
  logic wt_retire_valid;
  logic [WT_INDEX_WIDTH-1:0] wt_retire_index;
  logic [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  logic [WRITE_TRACKERS-1:0] wt_may_request;
  logic [WRITE_TRACKERS-1:0] wt_may_commit;
  logic [WRITE_TRACKERS-1:0] wt_chain_valid;
  logic [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  logic [READ_TRACKERS-1:0] rt_may_issue;
  logic [READ_TRACKERS-1:0] rt_order_point;
  logic [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  logic [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  logic [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  logic [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;
  logic [ID_WIDTH-1:0] wt_alloc_id;
  logic [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  logic [ID_WIDTH-1:0] rt_alloc_id;
  logic [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;
  logic rt_alloc_may_issue;
  logic rt_alloc_order_point;
  logic rt_link_valid;
  logic [LINE_ADDR_WIDTH-1:0] rt_link_line;
  logic rt_link_may_issue;

  // LINE REGISTER MODEL
  // The lines are offered from a register as the front end does, and the
  // key ports carry what that register takes at the next edge. The traffic
  // below fills the stage in front of it.
  logic p_wline_valid;
  logic [ID_WIDTH-1:0] p_wline_id;
  logic [IOCB_TAG_WIDTH-1:0] p_wline_tag;
  logic p_wline_relaxed;
  logic p_wline_ido;
  logic p_wline_poison;
  logic p_wline_nosnoop;
  logic [IOCB_OPCODE_WIDTH-1:0] p_wline_opcode;
  logic [R_INDEX_WIDTH-1:0] p_wline_rbidx;
  logic [IOCB_RTYPE_WIDTH-1:0] p_wline_rtype;
  logic [LINE_ADDR_WIDTH-1:0] p_wline_line;
  logic [IOCB_STAMP_WIDTH-1:0] p_wline_stamp;
  logic [B_INDEX_WIDTH-1:0] p_wline_bidx;
  logic p_rline_valid;
  logic [ID_WIDTH-1:0] p_rline_id;
  logic [IOCB_TAG_WIDTH-1:0] p_rline_tag;
  logic p_rline_relaxed;
  logic p_rline_ido;
  logic p_rline_nosnoop;
  logic [IOCB_OPCODE_WIDTH-1:0] p_rline_opcode;
  logic [IOCB_RTYPE_WIDTH-1:0] p_rline_rtype;
  logic [LINE_ADDR_WIDTH-1:0] p_rline_line;
  logic [IOCB_LINE_BYTES-1:0] p_rline_mask;
  logic [IOCB_STAMP_WIDTH-1:0] p_rline_stamp;
  logic [R_INDEX_WIDTH-1:0] p_rline_rbidx;
  logic wline_load;
  logic rline_load;

  assign wline_load = !s_wline_valid || s_wline_ready;
  assign rline_load = !s_rline_valid || s_rline_ready;

  iocb_order_table #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .R_BURSTS(R_BURSTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_wkey_load(wline_load),
      .s_wkey_id(p_wline_id),
      .s_wkey_tag(p_wline_tag),
      .s_wkey_line(p_wline_line),
      .s_wkey_opcode(p_wline_opcode),
      .s_wkey_rtype(p_wline_rtype),
      .s_wkey_stamp(wline_load ? p_wline_stamp : s_wline_stamp),
      .s_rkey_load(rline_load),
      .s_rkey_id(p_rline_id),
      .s_rkey_tag(p_rline_tag),
      .s_rkey_ido(p_rline_ido),
      .s_rkey_line(p_rline_line),
      .s_rkey_stamp(p_rline_stamp),
      .s_wline_valid(s_wline_valid),
      .s_wline_ready(s_wline_ready),
      .s_wline_id(s_wline_id),
      .s_wline_tag(s_wline_tag),
      .s_wline_relaxed(s_wline_relaxed),
      .s_wline_ido(s_wline_ido),
      .s_wline_poison(s_wline_poison),
      .s_wline_nosnoop(s_wline_nosnoop),
      .s_wline_opcode(s_wline_opcode),
      .s_wline_rtype(s_wline_rtype),
      .s_wline_line(s_wline_line),
      .s_wline_stamp(s_wline_stamp),
      .s_wline_bidx(s_wline_bidx),
      .s_wline_rbidx(s_wline_rbidx),
      .s_wline_hold(1'b0),
      .s_wline_index(s_wline_index),
      .s_rline_valid(s_rline_valid),
      .s_rline_ready(s_rline_ready),
      .s_rline_id(s_rline_id),
      .s_rline_tag(s_rline_tag),
      .s_rline_relaxed(s_rline_relaxed),
      .s_rline_ido(s_rline_ido),
      .s_rline_nosnoop(s_rline_nosnoop),
      .s_rline_opcode(s_rline_opcode),
      .s_rline_rtype(s_rline_rtype),
      .s_rline_line(s_rline_line),
      .s_rline_mask(s_rline_mask),
      .s_rline_stamp(s_rline_stamp),
      .s_read_frontier(s_read_frontier),
      .s_rline_rbidx(s_rline_rbidx),
      .s_rline_hold(1'b0),
      .wt_free_valid(wt_free_valid),
      .wt_free_index(wt_free_index),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_line(wt_alloc_line),
      .wt_alloc_opcode(wt_alloc_opcode),
      .wt_alloc_rtype(wt_alloc_rtype),
      .wt_alloc_nosnoop(wt_alloc_nosnoop),
      .wt_alloc_poison(wt_alloc_poison),
      .wt_alloc_bidx(wt_alloc_bidx),
      .wt_alloc_rt_index(wt_alloc_rt_index),
      .wt_alloc_id(wt_alloc_id),
      .wt_alloc_tag(wt_alloc_tag),
      .bar_alloc_valid(bar_alloc_valid),
      .bar_alloc_bidx(bar_alloc_bidx),
      .bar_bdone_valid(bar_bdone_valid),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_rtype(rt_alloc_rtype),
      .rt_alloc_nosnoop(rt_alloc_nosnoop),
      .rt_alloc_relaxed(rt_alloc_relaxed),
      .rt_alloc_mask(rt_alloc_mask),
      .rt_alloc_rbidx(rt_alloc_rbidx),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_alloc_id(rt_alloc_id),
      .rt_alloc_tag(rt_alloc_tag),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_alloc_order_point(rt_alloc_order_point),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .wt_barrier_blocked(wt_barrier_blocked),
      .wt_may_request(wt_may_request),
      .wt_reads_in(),
      .wt_may_commit(wt_may_commit),
      .wt_chain_valid(wt_chain_valid),
      .wt_chain_index_flat(wt_chain_index_flat),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .wt_id_flat(wt_id_flat),
      .wt_tag_flat(wt_tag_flat),
      .rt_id_flat(rt_id_flat),
      .rt_tag_flat(rt_tag_flat)
  );

  // TRAFFIC KNOBS
  int write_gap_percent;
  int read_gap_percent;
  int write_percent;
  int retire_percent;
  int chain_percent;
  int grant_latency_max;
  int long_grant_percent;
  int read_free_delay_max;
  int busy_delay;  // cycles from a write allocation to its wt_busy bit
  int relaxed_percent;
  int ido_percent;
  int barrier_percent;
  int device_percent;
  int skip_percent;
  int max_lines;
  int id_base;
  int id_count;
  int tag_count;
  int line_count;
  bit lifo_free;  // offer the most recently freed tracker first
  bit write_gate;
  bit read_gate;
  bit eager_reads;  // skip the front end's read hold, for same-cycle cases
  bit generating;
  longint bursts_left;

  // ENVIRONMENT STATE
  longint cycle;
  longint last_progress;
  int errors;
  longint checks;
  int next_serial;
  int next_name;
  longint next_stamp;
  longint next_read_number;
  order_model model;
  burst_item write_bursts[$];
  burst_item read_bursts[$];
  burst_item write_line_burst;  // on s_wline
  burst_item read_line_burst;
  burst_item pre_write_burst;  // in the stage before the line register
  burst_item pre_read_burst;
  write_record atomic_pending;  // atomic taken in the last cycle
  int atomic_rt_index;
  write_record tracker_write[WRITE_TRACKERS];
  longint write_freed_cycle[WRITE_TRACKERS];
  read_record tracker_read[READ_TRACKERS];
  longint read_freed_cycle[READ_TRACKERS];
  read_record reads_waiting[$];
  barrier_record barriers_waiting[$];
  barrier_record barriers_active[$];
  int bdones_due;  // completed barriers whose bdone is still to be sent
  int barriers_outstanding;  // allocated and not yet answered by bdone
  logic [WRITE_TRACKERS-1:0] blocked_last;
  logic [WRITE_TRACKERS-1:0] blocked_now;
  write_record force_retire;
  bit retired_now;
  bit retired_chain_valid;
  int retired_chain_index;
  longint device_stamp;
  longint device_cycle;
  longint write_transfers;
  longint read_transfers;
  longint retires;
  longint atomic_reads;
  longint chained_retires;
  longint barriers_done;
  longint bypass_reads;

  // REPORTING
  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL order_table: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // BURSTS
  function automatic burst_item new_burst(bit write, int id, int tag, bit relaxed, bit ido);
    burst_item burst;
    burst = new();
    burst.name = next_name++;
    burst.write = write;
    burst.stamp = next_stamp++;
    if (write) begin
      burst.read_number = next_read_number - 1;
    end else begin
      burst.read_number = next_read_number;
      next_read_number++;
    end
    burst.id = id;
    burst.tag = tag;
    burst.relaxed = relaxed;
    burst.ido = ido;
    burst.poison = 1'b0;
    burst.nosnoop = 1'b0;
    burst.rtype = IOCB_RTYPE_COHERENT;
    burst.opcode = IOCB_AXOP_NORMAL;
    burst.handed = 0;
    burst.handed_cycle = -1;
    burst.hold = 1'b0;
    burst.grant_latency = 2;
    burst.buffer_index = burst.name % (write ? B_BURSTS : R_BURSTS);
    return burst;
  endfunction

  function automatic burst_item add_write(int id, int tag, bit relaxed, bit ido, longint line,
                                          int count, bit hold);
    burst_item burst;
    burst = new_burst(1'b1, id, tag, relaxed, ido);
    for (int offset = 0; offset < count; offset++) burst.lines.push_back(line + longint'(offset));
    burst.hold = hold;
    write_bursts.push_back(burst);
    return burst;
  endfunction

  function automatic burst_item add_barrier(int id);
    burst_item burst;
    burst = new_burst(1'b1, id, 0, 1'b0, 1'b0);
    burst.barrier = 1'b1;
    burst.opcode = IOCB_AXOP_BARRIER;
    burst.lines.push_back(0);
    write_bursts.push_back(burst);
    return burst;
  endfunction

  function automatic burst_item add_read(int id, int tag, bit relaxed, bit ido, longint line,
                                         int count);
    burst_item burst;
    burst = new_burst(1'b0, id, tag, relaxed, ido);
    for (int offset = 0; offset < count; offset++) burst.lines.push_back(line + longint'(offset));
    read_bursts.push_back(burst);
    return burst;
  endfunction

  function automatic int percent();
    return $urandom_range(99, 0);
  endfunction

  function automatic void add_random_burst();
    burst_item burst;
    bit write;
    int lines;
    if (percent() < skip_percent) begin
      int skipped = $urandom_range(20, 1);
      next_stamp += longint'(skipped);
      next_read_number += longint'($urandom_range(skipped, 0));
    end
    write = percent() < write_percent;
    burst = new_burst(write, id_base + $urandom_range(id_count - 1, 0), $urandom_range(tag_count - 1, 0),
                      percent() < relaxed_percent, percent() < ido_percent);
    burst.poison = percent() < 5;
    burst.nosnoop = percent() < 10;
    if (percent() < device_percent) begin
      burst.rtype = IOCB_RTYPE_DEVICE;
    end else if (percent() < 10) begin
      burst.rtype = IOCB_RTYPE_NONCOHERENT;
    end
    burst.grant_latency = (percent() < long_grant_percent) ? $urandom_range(400, 100) :
        $urandom_range(grant_latency_max, 0);
    if (write && percent() < barrier_percent) begin
      burst.barrier = 1'b1;
      burst.opcode = IOCB_AXOP_BARRIER;
      burst.lines.push_back(0);
    end else begin
      // The front end refuses atomics in device regions.
      if (write && percent() < 3 && burst.rtype != IOCB_RTYPE_DEVICE) begin
        burst.opcode = IOCB_AXOP_ATOMIC_ADD + 4'($urandom_range(2, 0));
      end
      if (!write && percent() < 3) burst.opcode = IOCB_AXOP_CLEAN + 4'($urandom_range(1, 0));
      lines = $urandom_range(max_lines, 1);
      for (int line = 0; line < lines; line++) begin
        burst.lines.push_back(LINE_POOL + longint'($urandom_range(line_count - 1, 0)));
      end
    end
    if (write) write_bursts.push_back(burst);
    else read_bursts.push_back(burst);
    bursts_left--;
  endfunction

  // A read waits for every earlier write burst of its ID to be handed over.
  // Device lines on the two channels also go in acceptance order.
  function automatic bit read_may_go(burst_item burst);
    if (eager_reads) return 1;
    foreach (write_bursts[position]) begin
      if (write_bursts[position].stamp > burst.stamp) break;
      if (write_bursts[position].id == burst.id) return 0;
      if (burst.rtype == IOCB_RTYPE_DEVICE && write_bursts[position].rtype == IOCB_RTYPE_DEVICE &&
          !write_bursts[position].barrier) return 0;
    end
    return 1;
  endfunction

  function automatic bit write_may_go(burst_item burst);
    if (eager_reads || burst.barrier || burst.rtype != IOCB_RTYPE_DEVICE) return 1;
    foreach (read_bursts[position]) begin
      if (read_bursts[position].stamp > burst.stamp) break;
      if (read_bursts[position].rtype == IOCB_RTYPE_DEVICE) return 0;
    end
    return 1;
  endfunction

  function automatic logic [IOCB_LINE_BYTES-1:0] line_mask(longint line);
    return {line[31:0], ~line[31:0]};
  endfunction

  // EXPECTED ELIGIBILITY
  // The outputs are registers of the linked state, so a write transferred in
  // cycle t shows from t + 2 and a retire in cycle t until t + 1, except that
  // a successor of the retired write keeps it as its chain target until t + 2.
  // A write that
  // waits on a list and is not relaxed keeps its chain successor there
  // whatever its predecessors. Writes chain on the other list only without a
  // predecessor there.
  function automatic void expected_chain(write_record write, ref write_record view[$],
                                         ref write_record succ_view[$], output bit valid,
                                         output int index);
    write_record id_succ;
    write_record tag_succ;
    bit id_pred;
    bit tag_pred;
    bit id_ok;
    bit tag_ok;
    bit after;
    id_succ = null;
    tag_succ = null;
    id_pred = 1'b0;
    tag_pred = 1'b0;
    after = 1'b0;
    foreach (view[position]) begin
      write_record other;
      other = view[position];
      if (other == write) break;
      if (other.transfer_cycle <= cycle - 2 && other.id == write.id) begin
        id_pred = 1'b1;
        if (other.tag == write.tag) tag_pred = 1'b1;
      end
    end
    foreach (succ_view[position]) begin
      write_record other;
      other = succ_view[position];
      if (other == write) begin
        after = 1'b1;
      end else if (after && other.transfer_cycle <= cycle - 2 && other.id == write.id) begin
        if (id_succ == null) id_succ = other;
        if (tag_succ == null && other.tag == write.tag) tag_succ = other;
      end
    end
    id_ok = id_succ != null && !id_succ.ido && !id_succ.relaxed &&
        (!id_pred || (!write.ido && !write.relaxed));
    tag_ok = tag_succ != null && tag_succ.ido && !tag_succ.relaxed &&
        (!tag_pred || (write.ido && !write.relaxed));
    valid = id_ok || tag_ok;
    index = id_ok ? id_succ.index : tag_ok ? tag_succ.index : 0;
  endfunction

  task automatic check_eligibility();
    write_record view[$];
    write_record succ_view[$];
    model.visible(cycle - 1, view);
    model.visible(cycle - 2, succ_view);

    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      write_record write;
      bit expect_request;
      bit expect_commit;
      bit expect_chain;
      int chain_index;
      write = null;
      foreach (view[position]) begin
        if (view[position].index == index && view[position].transfer_cycle <= cycle - 2) begin
          write = view[position];
        end
      end
      expect_request = 1'b0;
      expect_commit = 1'b0;
      expect_chain = 1'b0;
      chain_index = 0;
      if (write != null) begin
        expect_request = model.may_request_at(write, cycle - 1) && !blocked_last[index];
        expect_commit = model.may_commit_at(write, cycle - 1) && !blocked_last[index];
        expected_chain(write, view, succ_view, expect_chain, chain_index);
      end
      checks += 3;
      if (wt_may_request[index] !== expect_request) begin
        fail($sformatf("write tracker %0d may_request %b, expected %b", index,
                       wt_may_request[index], expect_request));
      end
      if (wt_may_commit[index] !== expect_commit) begin
        fail($sformatf("write tracker %0d may_commit %b, expected %b", index,
                       wt_may_commit[index], expect_commit));
      end
      if (wt_chain_valid[index] !== expect_chain) begin
        fail($sformatf("write tracker %0d chain_valid %b, expected %b", index,
                       wt_chain_valid[index], expect_chain));
      end else if (expect_chain &&
                   int'(wt_chain_index_flat[index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) != chain_index) begin
        fail($sformatf("write tracker %0d chains to %0d, expected %0d", index,
                       wt_chain_index_flat[index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH], chain_index));
      end
    end

    // A read entry is written one cycle after rt_alloc.
    for (int index = 0; index < READ_TRACKERS; index++) begin
      read_record read;
      read = tracker_read[index];
      if (read != null && read.alloc_cycle < cycle - 1) begin
        checks += 2;
        if (rt_may_issue[index] !== model.may_issue_at(read, cycle - 2)) begin
          fail($sformatf("read tracker %0d may_issue %b, expected %b", index, rt_may_issue[index],
                         model.may_issue_at(read, cycle - 2)));
        end
        if (rt_order_point[index] !== model.order_point_at(read, cycle - 2)) begin
          fail($sformatf("read tracker %0d order_point %b, expected %b", index,
                         rt_order_point[index], model.order_point_at(read, cycle - 2)));
        end
      end
    end
  endtask

  // The table may hold a write line only for a barrier still waiting, for a
  // device write behind a device read in the read link stage and for an
  // atomic that would meet a read at the read free list. A read waits while
  // the read link stage is held by an atomic.
  task automatic check_ready();
    bit barrier;
    bit atomic;
    bit device_hold;
    bit expect_ready;
    expect_true(s_rline_ready === (rt_free_valid &&
                                   !(reads_waiting.size() > 0 && atomic_pending != null)),
                "read line ready differs from the expected");
    if (s_wline_valid) begin
      barrier = s_wline_opcode == IOCB_AXOP_BARRIER;
      atomic = is_atomic(s_wline_opcode);
      device_hold = 1'b0;
      if (!barrier && !atomic && s_wline_rtype == IOCB_RTYPE_DEVICE) begin
        foreach (reads_waiting[position]) begin
          if (reads_waiting[position].source.rtype == IOCB_RTYPE_DEVICE) device_hold = 1'b1;
        end
      end
      expect_ready = barrier ? !(barriers_waiting.size() > 0 && !bar_alloc_valid) :
          (wt_free_valid && !device_hold && barriers_waiting.size() == 0 &&
           (!atomic || (rt_free_valid && reads_waiting.size() == 0 && atomic_pending == null)));
      expect_true(s_wline_ready === expect_ready, "write line ready differs from the expected");
    end
  endtask

  // A waiting barrier may be allocated once every write handed over before it
  // shows on wt_busy, and must be allocated by the cycle after that.
  function automatic bit earlier_on_busy(longint since);
    foreach (barriers_waiting[0].earlier[position]) begin
      if (barriers_waiting[0].earlier[position].live &&
          barriers_waiting[0].earlier[position].busy_cycle > since) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic check_barrier_alloc();
    bit room;
    room = barriers_waiting.size() > 0 && barriers_outstanding < IOCB_BARRIERS;
    if (bar_alloc_valid !== 1'b0) begin
      expect_true(bar_alloc_valid === 1'b1 && room && earlier_on_busy(cycle),
                  "barrier allocated before it may be");
    end else begin
      expect_true(!(room && earlier_on_busy(cycle - 1)), "barrier allocation missing");
    end
  endtask

  function automatic void check_device_order(longint stamp);
    expect_true(stamp >= device_stamp, "device allocations out of acceptance order");
    expect_true(cycle != device_cycle, "two device allocations in one cycle");
    device_stamp = stamp;
    device_cycle = cycle;
  endfunction

  // EVENTS
  task automatic take_barrier_alloc();
    barrier_record barrier;
    if (barriers_waiting.size() == 0) begin
      fail("barrier allocation without a barrier");
      return;
    end
    barrier = barriers_waiting.pop_front();
    expect_true(bar_alloc_bidx === barrier.source.buffer_index[B_INDEX_WIDTH-1:0],
                "barrier allocation with the wrong burst index");
    foreach (barrier.earlier[position]) begin
      if (barrier.earlier[position].live) begin
        expect_true(wt_busy[barrier.earlier[position].index] === 1'b1,
                    "barrier allocated before an earlier write shows on wt_busy");
      end
    end
    barrier.alloc_cycle = cycle;
    barriers_outstanding++;
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      if (wt_busy[index] && tracker_write[index] != null) begin
        barrier.waits_for.push_back(tracker_write[index]);
      end
    end
    barriers_active.push_back(barrier);
  endtask

  function automatic bit is_atomic(logic [IOCB_OPCODE_WIDTH-1:0] opcode);
    return opcode == IOCB_AXOP_ATOMIC_ADD || opcode == IOCB_AXOP_ATOMIC_SWAP ||
        opcode == IOCB_AXOP_ATOMIC_CAS;
  endfunction

  // The read tracker of an atomic is allocated in the cycle after its write
  // and is never ordered, so it is kept out of the model's reads.
  task automatic take_atomic_read(write_record write);
    read_record read;
    int index;
    index = int'(rt_free_index);
    expect_true(rt_free_valid && rt_alloc_valid === 1'b1 && rt_alloc_index === rt_free_index &&
                tracker_read[index] == null && index == atomic_rt_index &&
                rt_alloc_wt_index === write.index[WT_INDEX_WIDTH-1:0],
                "atomic without its read tracker");
    expect_true(rt_alloc_line === write.line[LINE_ADDR_WIDTH-1:0] &&
                rt_alloc_opcode === write.source.opcode[IOCB_OPCODE_WIDTH-1:0] &&
                rt_alloc_relaxed === 1'b1 &&
                rt_alloc_rbidx === write.source.buffer_index[R_INDEX_WIDTH-1:0] &&
                rt_alloc_id === write.id[ID_WIDTH-1:0] && rt_alloc_tag === write.tag[IOCB_TAG_WIDTH-1:0] &&
                rt_alloc_may_issue === 1'b1 && rt_alloc_order_point === 1'b1,
                "atomic read tracker fields differ from the line");
    read = new();
    read.serial = next_serial++;
    read.index = index;
    read.source = write.source;
    read.id = write.id;
    read.tag = write.tag;
    read.relaxed = 1'b1;
    read.line = write.line;
    read.stamp = write.stamp;
    read.transfer_cycle = cycle;
    read.alloc_cycle = cycle;
    read.free_cycle = -1;
    tracker_read[index] = read;
    atomic_reads++;
  endtask

  task automatic take_write_line();
    burst_item burst;
    write_record write;
    barrier_record barrier;
    int index;
    burst = write_line_burst;
    write_transfers++;
    if (burst.barrier) begin
      expect_true(!wt_alloc_valid, "barrier took a write tracker");
      barrier = new();
      barrier.source = burst;
      foreach (model.writes[position]) barrier.earlier.push_back(model.writes[position]);
      barriers_waiting.push_back(barrier);
    end else begin
      index = int'(wt_free_index);
      expect_true(wt_free_valid && tracker_write[index] == null,
                  "write line taken without a free write tracker");
      expect_true(wt_alloc_valid === 1'b1 && wt_alloc_index === wt_free_index &&
                  s_wline_index === wt_free_index, "write allocation missing or on the wrong tracker");
      expect_true(wt_alloc_line === s_wline_line && wt_alloc_opcode === s_wline_opcode &&
                  wt_alloc_rtype === s_wline_rtype && wt_alloc_nosnoop === s_wline_nosnoop &&
                  wt_alloc_poison === s_wline_poison && wt_alloc_bidx === s_wline_bidx &&
                  wt_alloc_id === s_wline_id && wt_alloc_tag === s_wline_tag,
                  "write allocation fields differ from the line");
      expect_true(barriers_waiting.size() == 0, "write allocated ahead of an earlier barrier");
      write = new();
      write.serial = next_serial++;
      write.index = index;
      write.source = burst;
      write.id = burst.id;
      write.tag = burst.tag;
      write.ido = burst.ido;
      write.relaxed = burst.relaxed;
      write.line = burst.lines[burst.handed];
      write.stamp = burst.stamp;
      write.transfer_cycle = cycle;
      write.busy_cycle = cycle + longint'(busy_delay);
      write.grant_latency = burst.grant_latency;
      write.request_cycle = -1;
      model.add_write(write);
      burst.writes.push_back(write);
      tracker_write[index] = write;
      wt_line_flat[index*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] <= write.line[LINE_ADDR_WIDTH-1:0];
      if (is_atomic(s_wline_opcode)) begin
        expect_true(rt_free_valid && wt_alloc_rt_index === rt_free_index,
                    "atomic without a free read tracker");
        atomic_pending = write;
        atomic_rt_index = int'(rt_free_index);
      end
      if (burst.rtype == IOCB_RTYPE_DEVICE) check_device_order(burst.stamp);
    end
    burst.handed++;
    burst.handed_cycle = cycle;
    if (burst.handed == burst.lines.size()) void'(write_bursts.pop_front());
  endtask

  task automatic take_read_line();
    burst_item burst;
    read_record read;
    burst = read_line_burst;
    read_transfers++;
    read = new();
    read.serial = next_serial++;
    read.index = -1;
    read.source = burst;
    read.id = burst.id;
    read.tag = burst.tag;
    read.ido = burst.ido;
    read.relaxed = burst.relaxed;
    read.line = burst.lines[burst.handed];
    read.stamp = burst.stamp;
    read.transfer_cycle = cycle;
    read.free_cycle = -1;
    model.add_read(read);
    if (write_line_burst != null && s_wline_valid && s_wline_ready && !write_line_burst.barrier &&
        write_line_burst.stamp < read.stamp) begin
      bypass_reads++;
    end
    burst.reads.push_back(read);
    reads_waiting.push_back(read);
    burst.handed++;
    burst.handed_cycle = cycle;
    if (burst.handed == burst.lines.size()) void'(read_bursts.pop_front());
  endtask

  task automatic take_read_alloc();
    read_record read;
    int index;
    if (reads_waiting.size() == 0) begin
      fail("read allocation without a read line");
      return;
    end
    read = reads_waiting.pop_front();
    index = int'(rt_alloc_index);
    expect_true(rt_free_valid && rt_alloc_index === rt_free_index && tracker_read[index] == null,
                "read allocation not on the free head");
    expect_true(rt_alloc_line === read.line[LINE_ADDR_WIDTH-1:0] &&
                rt_alloc_opcode === read.source.opcode[IOCB_OPCODE_WIDTH-1:0] &&
                rt_alloc_rtype === read.source.rtype[IOCB_RTYPE_WIDTH-1:0] &&
                rt_alloc_nosnoop === read.source.nosnoop && rt_alloc_relaxed === read.relaxed &&
                rt_alloc_mask === line_mask(read.line) &&
                rt_alloc_rbidx === read.source.buffer_index[R_INDEX_WIDTH-1:0] &&
                rt_alloc_id === read.id[ID_WIDTH-1:0] && rt_alloc_tag === read.tag[IOCB_TAG_WIDTH-1:0],
                "read allocation fields differ from the line");
    expect_true(rt_alloc_id === read.id[ID_WIDTH-1:0] && rt_alloc_tag === read.tag[IOCB_TAG_WIDTH-1:0],
                "read allocation ID or tag differs from the line");
    expect_true(rt_alloc_may_issue === model.may_issue_at(read, cycle - 1),
                $sformatf("read tracker %0d may_issue %b with its allocation, expected %b",
                          index, rt_alloc_may_issue, model.may_issue_at(read, cycle - 1)));
    expect_true(rt_alloc_order_point === model.order_point_at(read, cycle - 1),
                $sformatf("read tracker %0d order_point %b with its allocation, expected %b",
                          index, rt_alloc_order_point, model.order_point_at(read, cycle - 1)));
    read.index = index;
    read.alloc_cycle = cycle;
    tracker_read[index] = read;
    if (read.source.rtype == IOCB_RTYPE_DEVICE) check_device_order(read.stamp);
  endtask

  task automatic take_retire();
    write_record write;
    int index;
    index = int'(wt_retire_index);
    write = tracker_write[index];
    if (write == null) begin
      fail($sformatf("retire of free write tracker %0d", index));
      return;
    end
    expect_true(wt_id_flat[index*ID_WIDTH+:ID_WIDTH] === write.id[ID_WIDTH-1:0] &&
                wt_tag_flat[index*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] === write.tag[IOCB_TAG_WIDTH-1:0],
                "write ID or tag export differs");
    model.retire(write, cycle);
    tracker_write[index] = null;
    write_freed_cycle[index] = cycle;
    wt_busy[index] <= 1'b0;
    retired_now = 1'b1;
    retired_chain_valid = wt_chain_valid[index];
    retired_chain_index = int'(wt_chain_index_flat[index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]);
    retires++;
  endtask

  task automatic raise_busy();
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      if (tracker_write[index] != null && tracker_write[index].busy_cycle == cycle + 1) begin
        wt_busy[index] <= 1'b1;
      end
    end
  endtask

  task automatic release_reads();
    for (int index = 0; index < READ_TRACKERS; index++) begin
      if (tracker_read[index] != null && tracker_read[index].free_cycle == cycle) begin
        expect_true(rt_id_flat[index*ID_WIDTH+:ID_WIDTH] === tracker_read[index].id[ID_WIDTH-1:0] &&
                    rt_tag_flat[index*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ===
                    tracker_read[index].tag[IOCB_TAG_WIDTH-1:0], "read ID or tag export differs");
        tracker_read[index] = null;
        read_freed_cycle[index] = cycle;
      end
    end
  endtask

  // The maintenance unit blocks writes allocated after a barrier until every
  // write that was busy at the barrier allocation has retired, and then
  // answers the barrier with one bdone pulse.
  task automatic update_barriers();
    logic [WRITE_TRACKERS-1:0] blocked;
    for (int position = barriers_active.size() - 1; position >= 0; position--) begin
      bit done;
      done = 1'b1;
      foreach (barriers_active[position].waits_for[earlier]) begin
        if (barriers_active[position].waits_for[earlier].live) done = 1'b0;
      end
      if (done) begin
        barriers_active.delete(position);
        barriers_done++;
        bdones_due++;
      end
    end
    blocked = '0;
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      if (tracker_write[index] != null) begin
        foreach (barriers_active[position]) begin
          if (barriers_active[position].alloc_cycle < tracker_write[index].transfer_cycle) begin
            blocked[index] = 1'b1;
          end
        end
      end
    end
    blocked_last = wt_barrier_blocked;
    blocked_now = blocked;
    wt_barrier_blocked <= blocked;

    if (bar_bdone_valid) barriers_outstanding--;
    bar_bdone_valid <= bdones_due > 0;
    if (bdones_due > 0) bdones_due--;
  endtask

  // NEXT CYCLE
  function automatic bit granted(write_record write, longint at);
    return write.request_cycle >= 0 && !write.source.hold &&
        at >= write.request_cycle + longint'(write.grant_latency);
  endfunction

  task automatic plan_retire();
    write_record pick;
    write_record candidates[$];
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      if (tracker_write[index] != null && wt_may_request[index] &&
          tracker_write[index].request_cycle < 0) begin
        tracker_write[index].request_cycle = cycle;
      end
    end

    pick = null;
    if (force_retire != null) begin
      pick = force_retire;
      force_retire = null;
      expect_true(pick.live && wt_may_request[pick.index] && wt_may_commit[pick.index],
                  "forced retire of a write the table does not allow");
    end else if (retired_now && retired_chain_valid && percent() < chain_percent) begin
      if (tracker_write[retired_chain_index] != null &&
          granted(tracker_write[retired_chain_index], cycle + 1)) begin
        pick = tracker_write[retired_chain_index];
        chained_retires++;
      end
    end
    if (pick == null && percent() < retire_percent) begin
      for (int index = 0; index < WRITE_TRACKERS; index++) begin
        if (tracker_write[index] != null && granted(tracker_write[index], cycle + 1) &&
            wt_may_request[index] && wt_may_commit[index]) begin
          candidates.push_back(tracker_write[index]);
        end
      end
      if (candidates.size() > 0) pick = candidates[$urandom_range(candidates.size() - 1, 0)];
    end

    if (pick != null && pick.live) begin
      if (!model.may_request(pick) || !model.may_commit(pick) || blocked_now[pick.index]) begin
        fail($sformatf("write tracker %0d commits against the ordering rules", pick.index));
      end
      wt_retire_valid <= 1'b1;
      wt_retire_index <= pick.index[WT_INDEX_WIDTH-1:0];
    end else begin
      wt_retire_valid <= 1'b0;
    end
  endtask

  task automatic plan_read_frees();
    for (int index = 0; index < READ_TRACKERS; index++) begin
      if (tracker_read[index] != null && tracker_read[index].free_cycle < 0 &&
          tracker_read[index].alloc_cycle < cycle - 1 && rt_may_issue[index] &&
          rt_order_point[index]) begin
        tracker_read[index].free_cycle = cycle + 1 + longint'($urandom_range(read_free_delay_max, 0));
      end
    end
  endtask

  // Free lists offer a tracker from the second cycle after it was freed.
  task automatic choose_heads();
    int pick;
    longint latest;
    int options[$];
    if (!wt_free_valid || wt_alloc_valid) begin
      options.delete();
      for (int index = 0; index < WRITE_TRACKERS; index++) begin
        if (tracker_write[index] == null && write_freed_cycle[index] < cycle) options.push_back(index);
      end
      if (options.size() == 0) begin
        wt_free_valid <= 1'b0;
      end else begin
        pick = options[$urandom_range(options.size() - 1, 0)];
        if (lifo_free) begin
          latest = write_freed_cycle[pick];
          foreach (options[position]) begin
            if (write_freed_cycle[options[position]] > latest) begin
              pick = options[position];
              latest = write_freed_cycle[pick];
            end
          end
        end
        wt_free_valid <= 1'b1;
        wt_free_index <= pick[WT_INDEX_WIDTH-1:0];
      end
    end

    if (!rt_free_valid || rt_alloc_valid) begin
      options.delete();
      for (int index = 0; index < READ_TRACKERS; index++) begin
        if (tracker_read[index] == null && read_freed_cycle[index] < cycle) options.push_back(index);
      end
      if (options.size() == 0) begin
        rt_free_valid <= 1'b0;
      end else begin
        pick = options[$urandom_range(options.size() - 1, 0)];
        rt_free_valid <= 1'b1;
        rt_free_index <= pick[RT_INDEX_WIDTH-1:0];
      end
    end
  endtask

  // The oldest read still to be handed over, as the front end reports it.
  function automatic logic [IOCB_STAMP_WIDTH-1:0] read_frontier();
    longint number = (read_bursts.size() > 0) ? read_bursts[0].read_number : next_read_number;
    return number[IOCB_STAMP_WIDTH-1:0];
  endfunction

  // The next burst with a line not yet given to the line register model.
  function automatic burst_item next_to_present(ref burst_item bursts[$]);
    foreach (bursts[position]) begin
      if (bursts[position].presented < bursts[position].lines.size()) return bursts[position];
    end
    return null;
  endfunction

  task automatic present_lines(bit write_take, bit read_take);
    burst_item burst;
    longint line;

    // line registers
    if (!s_wline_valid || write_take) begin
      s_wline_valid <= p_wline_valid;
      s_wline_id <= p_wline_id;
      s_wline_tag <= p_wline_tag;
      s_wline_relaxed <= p_wline_relaxed;
      s_wline_ido <= p_wline_ido;
      s_wline_poison <= p_wline_poison;
      s_wline_nosnoop <= p_wline_nosnoop;
      s_wline_opcode <= p_wline_opcode;
      s_wline_rtype <= p_wline_rtype;
      s_wline_line <= p_wline_line;
      s_wline_stamp <= p_wline_stamp;
      s_wline_bidx <= p_wline_bidx;
      s_wline_rbidx <= p_wline_rbidx;
      write_line_burst = p_wline_valid ? pre_write_burst : null;
      if (p_wline_valid) pre_write_burst = null;
    end
    if (!s_rline_valid || read_take) begin
      s_rline_valid <= p_rline_valid;
      s_rline_id <= p_rline_id;
      s_rline_tag <= p_rline_tag;
      s_rline_relaxed <= p_rline_relaxed;
      s_rline_ido <= p_rline_ido;
      s_rline_nosnoop <= p_rline_nosnoop;
      s_rline_opcode <= p_rline_opcode;
      s_rline_rtype <= p_rline_rtype;
      s_rline_line <= p_rline_line;
      s_rline_mask <= p_rline_mask;
      s_rline_stamp <= p_rline_stamp;
      s_rline_rbidx <= p_rline_rbidx;
      read_line_burst = p_rline_valid ? pre_read_burst : null;
      if (p_rline_valid) pre_read_burst = null;
    end

    // stage in front of them
    if (pre_write_burst == null) begin
      p_wline_valid <= 1'b0;
      burst = next_to_present(write_bursts);
      if (write_gate && burst != null && percent() >= write_gap_percent && write_may_go(burst)) begin
        line = burst.lines[burst.presented];
        burst.presented++;
        pre_write_burst = burst;
        p_wline_valid <= 1'b1;
        p_wline_id <= burst.id[ID_WIDTH-1:0];
        p_wline_tag <= burst.tag[IOCB_TAG_WIDTH-1:0];
        p_wline_relaxed <= burst.relaxed;
        p_wline_ido <= burst.ido;
        p_wline_poison <= burst.poison;
        p_wline_nosnoop <= burst.nosnoop;
        p_wline_opcode <= burst.opcode[IOCB_OPCODE_WIDTH-1:0];
        p_wline_rtype <= burst.rtype[IOCB_RTYPE_WIDTH-1:0];
        p_wline_line <= line[LINE_ADDR_WIDTH-1:0];
        p_wline_stamp <= burst.read_number[IOCB_STAMP_WIDTH-1:0];
        p_wline_bidx <= burst.buffer_index[B_INDEX_WIDTH-1:0];
        p_wline_rbidx <= burst.buffer_index[R_INDEX_WIDTH-1:0];
      end
    end

    if (pre_read_burst == null) begin
      p_rline_valid <= 1'b0;
      burst = next_to_present(read_bursts);
      if (read_gate && burst != null && percent() >= read_gap_percent && read_may_go(burst)) begin
        line = burst.lines[burst.presented];
        burst.presented++;
        pre_read_burst = burst;
        p_rline_valid <= 1'b1;
        p_rline_id <= burst.id[ID_WIDTH-1:0];
        p_rline_tag <= burst.tag[IOCB_TAG_WIDTH-1:0];
        p_rline_relaxed <= burst.relaxed;
        p_rline_ido <= burst.ido;
        p_rline_nosnoop <= burst.nosnoop;
        p_rline_opcode <= burst.opcode[IOCB_OPCODE_WIDTH-1:0];
        p_rline_rtype <= burst.rtype[IOCB_RTYPE_WIDTH-1:0];
        p_rline_line <= line[LINE_ADDR_WIDTH-1:0];
        p_rline_mask <= line_mask(line);
        p_rline_stamp <= burst.read_number[IOCB_STAMP_WIDTH-1:0];
        p_rline_rbidx <= burst.buffer_index[R_INDEX_WIDTH-1:0];
      end
    end

    s_read_frontier <= read_frontier();
  endtask

  // One cycle of the front end, trackers and maintenance unit. Outputs are
  // checked against the model before the cycle's own events are applied.
  task automatic environment_step();
    bit write_take;
    bit read_take;
    write_record atomic_now;
    write_take = s_wline_valid && s_wline_ready;
    read_take = s_rline_valid && s_rline_ready;
    retired_now = 1'b0;

    check_eligibility();
    check_ready();
    expect_true(reads_waiting.size() == 0 || !rt_free_valid || rt_alloc_valid,
                "read line not allocated while a read tracker is free");
    check_barrier_alloc();
    expect_true(!(bar_alloc_valid && wt_alloc_valid), "write allocated with a barrier");

    atomic_now = atomic_pending;
    atomic_pending = null;
    if (bar_alloc_valid) take_barrier_alloc();
    if (write_take) take_write_line();
    else expect_true(!wt_alloc_valid, "write allocation without a write line");
    if (read_take) take_read_line();
    if (atomic_now != null) begin
      take_atomic_read(atomic_now);
    end else if (rt_alloc_valid) begin
      take_read_alloc();
    end
    if (wt_retire_valid) take_retire();
    raise_busy();
    release_reads();
    update_barriers();
    if (write_take || read_take || rt_alloc_valid || wt_retire_valid) last_progress = cycle;

    plan_retire();
    plan_read_frees();
    choose_heads();
    while (generating && bursts_left > 0 && write_bursts.size() + read_bursts.size() < 8) begin
      add_random_burst();
    end
    present_lines(write_take, read_take);

    if (cycle - last_progress > STALL_LIMIT) begin
      fail($sformatf("no progress for %0d cycles", STALL_LIMIT));
      last_progress = cycle;
    end
    cycle++;
  endtask

  always @(posedge clk) begin
    if (rst_n) environment_step();
  end

  // RESET
  task automatic clear_environment();
    model = new();
    write_bursts.delete();
    read_bursts.delete();
    write_line_burst = null;
    read_line_burst = null;
    reads_waiting.delete();
    barriers_waiting.delete();
    barriers_active.delete();
    force_retire = null;
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      tracker_write[index] = null;
      write_freed_cycle[index] = -10;
    end
    for (int index = 0; index < READ_TRACKERS; index++) begin
      tracker_read[index] = null;
      read_freed_cycle[index] = -10;
    end
    blocked_last = '0;
    blocked_now = '0;
    bdones_due = 0;
    barriers_outstanding = 0;
    bar_bdone_valid = 1'b0;
    device_stamp = 0;
    device_cycle = -1;
    s_wline_valid = 1'b0;
    s_rline_valid = 1'b0;
    p_wline_valid = 1'b0;
    p_rline_valid = 1'b0;
    pre_write_burst = null;
    pre_read_burst = null;
    atomic_pending = null;
    s_read_frontier = read_frontier();
    wt_free_valid = 1'b0;
    wt_free_index = '0;
    rt_free_valid = 1'b0;
    rt_free_index = '0;
    wt_busy = '0;
    wt_line_flat = '0;
    wt_retire_valid = 1'b0;
    wt_retire_index = '0;
    wt_barrier_blocked = '0;
  endtask

  // Reset in the middle of traffic: everything in flight is dropped, and
  // traffic resumes in the first cycle after reset.
  task automatic reset_cycles(int count);
    @(negedge clk);
    rst_n = 1'b0;
    clear_environment();
    repeat (count) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  // DIRECTED HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_handed(burst_item burst);
    longint start;
    start = cycle;
    while (burst.handed < burst.lines.size()) begin
      @(negedge clk);
      if (cycle - start > STALL_LIMIT) begin
        fail($sformatf("burst %0d not handed over", burst.name));
        return;
      end
    end
  endtask

  task automatic wait_allocated(burst_item burst);
    wait_handed(burst);
    while (burst.reads[burst.reads.size()-1].index < 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  task automatic wait_retired(burst_item burst);
    bit live;
    longint start;
    wait_handed(burst);
    start = cycle;
    do begin
      live = 1'b0;
      foreach (burst.writes[position]) if (burst.writes[position].live) live = 1'b1;
      if (live) @(negedge clk);
      if (cycle - start > STALL_LIMIT) begin
        fail($sformatf("burst %0d not retired", burst.name));
        return;
      end
    end while (live);
  endtask

  function automatic bit quiet();
    if (write_bursts.size() > 0 || read_bursts.size() > 0 || s_wline_valid || s_rline_valid ||
        p_wline_valid || p_rline_valid) return 0;
    if (model.writes.size() > 0 || reads_waiting.size() > 0 || barriers_waiting.size() > 0) return 0;
    foreach (tracker_read[index]) if (tracker_read[index] != null) return 0;
    return 1;
  endfunction

  task automatic wait_quiet();
    longint start;
    start = cycle;
    while (!quiet()) begin
      @(negedge clk);
      if (cycle - start > 4 * STALL_LIMIT) begin
        fail($sformatf("traffic did not drain: %0d writes live, %0d write and %0d read bursts queued",
                       model.writes.size(), write_bursts.size(), read_bursts.size()));
        return;
      end
    end
    wait_cycles(2);
  endtask

  task automatic release_all();
    for (int index = 0; index < WRITE_TRACKERS; index++) begin
      if (tracker_write[index] != null) tracker_write[index].source.hold = 1'b0;
    end
    foreach (write_bursts[position]) write_bursts[position].hold = 1'b0;
  endtask

  function automatic int write_index(burst_item burst, int line);
    return burst.writes[line].index;
  endfunction

  function automatic int read_index(burst_item burst, int line);
    return burst.reads[line].index;
  endfunction

  task automatic directed_knobs();
    write_gap_percent = 0;
    read_gap_percent = 0;
    retire_percent = 100;
    chain_percent = 100;
    read_free_delay_max = 2;
    busy_delay = 1;
    lifo_free = 1'b1;
    write_gate = 1'b1;
    read_gate = 1'b1;
    eager_reads = 1'b0;
    generating = 1'b0;
  endtask

  // DIRECTED CASES
  // A partial write after a full write to one line, and a write of another
  // ID to that line, ask for ownership only once the older write is gone.
  task automatic case_same_line();
    burst_item full;
    burst_item partial;
    burst_item other;
    $display("case same_line");
    full = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    partial = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b0);
    other = add_write(2, 0, 1'b0, 1'b0, LINE_A, 1, 1'b0);
    wait_handed(other);
    wait_cycles(4);
    expect_true(wt_may_request[write_index(full, 0)] && wt_may_commit[write_index(full, 0)],
                "same_line: first write not eligible");
    expect_true(!wt_may_request[write_index(partial, 0)], "same_line: second write asks early");
    expect_true(!wt_may_request[write_index(other, 0)], "same_line: other ID asks early");
    expect_true(wt_may_commit[write_index(other, 0)], "same_line: other ID is ordered behind");
    full.hold = 1'b0;
    wait_retired(other);
    wait_quiet();
  endtask

  // Writes after a barrier wait for the writes before it, and a barrier is
  // accepted with no write tracker free.
  task automatic case_barrier();
    burst_item earlier;
    burst_item barrier;
    burst_item behind;
    burst_item fill[$];
    $display("case barrier");
    earlier = add_write(1, 0, 1'b0, 1'b0, LINE_A, 2, 1'b1);
    barrier = add_barrier(3);
    behind = add_write(2, 0, 1'b1, 1'b0, LINE_B, 1, 1'b0);
    wait_handed(behind);
    wait_cycles(4);
    expect_true(barriers_active.size() == 1, "barrier: not allocated");
    expect_true(!wt_may_request[write_index(behind, 0)] && !wt_may_commit[write_index(behind, 0)],
                "barrier: later write not blocked");
    earlier.hold = 1'b0;
    wait_retired(behind);
    wait_quiet();

    for (int count = 0; count < WRITE_TRACKERS; count++) begin
      fill.push_back(add_write(4, 0, 1'b0, 1'b0, LINE_C + 2 * count, 1, 1'b1));
    end
    barrier = add_barrier(4);
    wait_handed(barrier);
    expect_true(!wt_free_valid, "barrier: write trackers were not all in use");
    wait_cycles(2);
    expect_true(barriers_active.size() == 1, "barrier: not allocated with trackers full");
    release_all();
    wait_quiet();

    // one barrier more than the maintenance unit holds
    earlier = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    for (int count = 0; count <= IOCB_BARRIERS; count++) barrier = add_barrier(count);
    behind = add_write(2, 0, 1'b0, 1'b0, LINE_B, 1, 1'b0);
    wait_handed(barrier);
    wait_cycles(4);
    expect_true(barriers_active.size() == IOCB_BARRIERS && barriers_waiting.size() == 1,
                "barrier: more barriers allocated than the maintenance unit holds");
    expect_true(behind.handed == 0, "barrier: write passed a barrier waiting for its turn");
    earlier.hold = 1'b0;
    wait_quiet();
  endtask

  // A barrier waits in the link stage while IOCB_BARRIERS barriers have no
  // bdone yet, and while a write handed over before it is not on wt_busy.
  task automatic case_barrier_wait();
    burst_item earlier;
    burst_item barrier;
    burst_item extra;
    burst_item behind;
    int last_index;
    $display("case barrier_wait");

    // maintenance entries all taken
    earlier = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    for (int count = 0; count < IOCB_BARRIERS; count++) barrier = add_barrier(count);
    wait_handed(barrier);
    wait_cycles(2);
    expect_true(barriers_outstanding == IOCB_BARRIERS, "barrier_wait: barriers not all allocated");
    extra = add_barrier(IOCB_BARRIERS);
    behind = add_write(2, 0, 1'b0, 1'b0, LINE_B, 1, 1'b0);
    wait_handed(extra);
    wait_cycles(6);
    expect_true(barriers_outstanding == IOCB_BARRIERS && barriers_waiting.size() == 1 &&
                bar_alloc_valid === 1'b0, "barrier_wait: barrier allocated with no entry free");
    expect_true(behind.handed == 0 && s_wline_ready === 1'b0,
                "barrier_wait: write passed a waiting barrier");
    earlier.hold = 1'b0;
    wait_quiet();

    // With wt_busy three cycles after the allocation, the last write is still
    // off wt_busy while the barrier sits in the link stage.
    busy_delay = 3;
    for (int lines = 1; lines <= 3; lines += 2) begin
      write_gate = 1'b0;
      earlier = add_write(3, 0, 1'b0, 1'b0, LINE_C, lines, 1'b1);
      barrier = add_barrier(3);
      behind = add_write(4, 0, 1'b1, 1'b0, LINE_A, 1, 1'b0);
      wait_cycles(1);
      write_gate = 1'b1;
      wait_handed(barrier);
      last_index = write_index(earlier, lines - 1);
      expect_true(barrier.handed_cycle == earlier.handed_cycle + 1,
                  "barrier_wait: barrier not handed over right after the write");
      expect_true(wt_busy[last_index] === 1'b0 && bar_alloc_valid === 1'b0,
                  "barrier_wait: barrier allocated before the write shows on wt_busy");
      wait_handed(behind);
      wait_cycles(4);
      expect_true(barriers_active.size() == 1 && barriers_active[0].waits_for.size() == lines,
                  "barrier_wait: barrier does not wait for the earlier writes");
      expect_true(!wt_may_request[write_index(behind, 0)] && !wt_may_commit[write_index(behind, 0)],
                  "barrier_wait: later write not blocked");
      earlier.hold = 1'b0;
      wait_quiet();
    end
    busy_delay = 1;
  endtask

  // Every write sits on its ID list and its ID-and-tag list.
  task automatic case_ido_streams();
    burst_item tag_u;
    burst_item tag_t;
    burst_item read;
    burst_item plain;
    $display("case ido_streams");
    tag_u = add_write(5, 1, 1'b0, 1'b1, LINE_A, 1, 1'b1);
    tag_t = add_write(5, 2, 1'b0, 1'b1, LINE_B, 1, 1'b0);
    read = add_read(5, 1, 1'b0, 1'b0, LINE_C, 1);
    plain = add_write(5, 1, 1'b0, 1'b0, LINE_D, 1, 1'b0);
    wait_retired(tag_t);
    wait_allocated(read);
    wait_cycles(3);
    expect_true(!rt_order_point[read_index(read, 0)], "ido_streams: read passed the other tag");
    expect_true(!wt_may_commit[write_index(plain, 0)], "ido_streams: plain write passed");
    tag_u.hold = 1'b0;
    wait_quiet();
  endtask

  // The tail of a stream retires in the compare or link cycle of the next
  // write, and its tracker comes back two cycles later.
  task automatic case_freed_during_compare();
    burst_item oldest;
    burst_item tail;
    $display("case freed_during_compare");
    for (int delay = 0; delay < 2; delay++) begin
      for (int relaxed_tail = 0; relaxed_tail < 2; relaxed_tail++) begin
        burst_item later[$];
        bit reused;
        oldest = (relaxed_tail != 0) ? add_write(2, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1) : null;
        tail = add_write(2, 0, relaxed_tail[0], 1'b0, LINE_B, 1, 1'b1);
        wait_handed(tail);
        wait_cycles(4);
        write_gate = 1'b0;
        for (int count = 0; count < 4; count++) begin
          later.push_back(add_write(2, 0, 1'b0, 1'b0, LINE_C + longint'(count), 1, 1'b1));
        end
        wait_cycles(1);
        write_gate = 1'b1;
        if (delay == 1) wait_cycles(1);
        force_retire = tail.writes[0];
        wait_handed(later[3]);
        wait_cycles(3);
        reused = 1'b0;
        foreach (later[position]) begin
          if (write_index(later[position], 0) == tail.writes[0].index) reused = 1'b1;
        end
        expect_true(reused, "freed_during_compare: tracker not reused");
        expect_true((relaxed_tail != 0) ? !wt_may_commit[write_index(later[0], 0)] :
                    wt_may_commit[write_index(later[0], 0)],
                    "freed_during_compare: wrong predecessor");
        for (int position = 1; position < 4; position++) begin
          expect_true(!wt_may_commit[write_index(later[position], 0)],
                      "freed_during_compare: later write passed");
        end
        release_all();
        wait_quiet();
      end
    end
  endtask

  // Three unlinks in three cycles step one read pointer each time.
  task automatic case_retire_steps();
    burst_item first;
    burst_item middle;
    burst_item last;
    burst_item read;
    burst_item same_line;
    $display("case retire_steps");
    first = add_write(3, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    middle = add_write(3, 0, 1'b1, 1'b0, LINE_B, 1, 1'b1);
    last = add_write(3, 0, 1'b1, 1'b0, LINE_C, 1, 1'b1);
    read = add_read(3, 0, 1'b0, 1'b0, LINE_E, 1);
    same_line = add_read(3, 0, 1'b0, 1'b0, LINE_B, 1);
    wait_allocated(same_line);
    wait_cycles(3);
    expect_true(!rt_order_point[read_index(read, 0)], "retire_steps: read not behind the writes");
    expect_true(!rt_may_issue[read_index(same_line, 0)], "retire_steps: same-line read issues");
    force_retire = last.writes[0];
    wait_cycles(1);
    force_retire = middle.writes[0];
    wait_cycles(1);
    force_retire = first.writes[0];
    wait_cycles(3);
    expect_true(!first.writes[0].live && !middle.writes[0].live && !last.writes[0].live,
                "retire_steps: forced retires missing");
    wait_quiet();
  endtask

  // D9(1): the chain goes only to a successor whose own stream has the
  // committing write as its oldest member.
  task automatic case_chain_rule();
    burst_item plain_old;
    burst_item tagged_old;
    burst_item plain_new;
    burst_item tagged_new;
    $display("case chain_rule");
    plain_old = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    tagged_old = add_write(1, 5, 1'b0, 1'b1, LINE_B, 1, 1'b1);
    plain_new = add_write(1, 0, 1'b0, 1'b0, LINE_C, 1, 1'b0);
    tagged_new = add_write(1, 5, 1'b0, 1'b1, LINE_D, 1, 1'b0);
    wait_handed(tagged_new);
    wait_cycles(4);
    expect_true(wt_chain_valid[write_index(tagged_old, 0)] &&
                int'(wt_chain_index_flat[write_index(tagged_old, 0)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) ==
                write_index(tagged_new, 0), "chain_rule: tagged write does not chain to its tag");
    expect_true(!wt_chain_valid[write_index(plain_old, 0)],
                "chain_rule: chain to a write with two older writes on its stream");
    tagged_old.hold = 1'b0;
    wait_retired(tagged_new);
    wait_cycles(2);
    expect_true(wt_chain_valid[write_index(plain_old, 0)] &&
                int'(wt_chain_index_flat[write_index(plain_old, 0)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) ==
                write_index(plain_new, 0), "chain_rule: plain write does not chain once alone");
    plain_old.hold = 1'b0;
    wait_quiet();
  endtask

  // D9(3): a read links only behind writes accepted before it.
  task automatic case_stamps();
    burst_item write;
    burst_item later;
    burst_item read;
    $display("case stamps");

    // write and read of one ID handed over in the same cycle
    eager_reads = 1'b1;
    write_gate = 1'b0;
    read_gate = 1'b0;
    write = add_write(2, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    read = add_read(2, 0, 1'b0, 1'b0, LINE_B, 1);
    wait_cycles(1);
    write_gate = 1'b1;
    read_gate = 1'b1;
    wait_allocated(read);
    eager_reads = 1'b0;
    expect_true(read.reads[0].transfer_cycle == write.writes[0].transfer_cycle,
                "stamps: lines not handed over together");
    expect_true(!rt_order_point[read_index(read, 0)], "stamps: read passed the same-cycle write");
    write.hold = 1'b0;
    wait_quiet();

    // AR accepted before an AW whose line is allocated first
    read_gate = 1'b0;
    read = add_read(2, 0, 1'b0, 1'b0, LINE_A, 1);
    write = add_write(2, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    wait_handed(write);
    wait_cycles(2);
    read_gate = 1'b1;
    wait_allocated(read);
    expect_true(rt_order_point[read_index(read, 0)] && rt_may_issue[read_index(read, 0)],
                "stamps: read waits for a later write");
    write.hold = 1'b0;
    wait_quiet();

    // older and younger writes on the read's lists
    read_gate = 1'b0;
    write = add_write(4, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    read = add_read(4, 0, 1'b0, 1'b0, LINE_A, 1);
    later = add_write(4, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    wait_handed(later);
    wait_cycles(2);
    read_gate = 1'b1;
    wait_allocated(read);
    expect_true(!rt_order_point[read_index(read, 0)] && !rt_may_issue[read_index(read, 0)],
                "stamps: read does not wait for the older write");
    write.hold = 1'b0;
    wait_retired(write);
    wait_cycles(3);
    expect_true(rt_order_point[read_index(read, 0)] && rt_may_issue[read_index(read, 0)] &&
                later.writes[0].live, "stamps: read waits for the younger write");
    later.hold = 1'b0;
    wait_quiet();

    // read right behind the write in the link stage, closer than the front
    // end's read hold allows
    eager_reads = 1'b1;
    write_gate = 1'b0;
    read_gate = 1'b0;
    write = add_write(6, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    read = add_read(6, 0, 1'b0, 1'b0, LINE_B, 1);
    write_gate = 1'b1;
    wait_cycles(1);
    read_gate = 1'b1;
    wait_allocated(read);
    eager_reads = 1'b0;
    expect_true(read.reads[0].transfer_cycle == write.writes[0].transfer_cycle + 1,
                "stamps: read not handed over right after the write");
    expect_true(!rt_order_point[read_index(read, 0)], "stamps: read passed the write in link");
    write.hold = 1'b0;
    wait_quiet();
  endtask

  // An older device read and a younger device write, released together. The
  // front end offers the write only after the read has handed over its lines,
  // and the table holds it while the read waits in the read link stage.
  task automatic case_device_order();
    burst_item read;
    burst_item write;
    $display("case device_order");
    eager_reads = 1'b0;
    write_gate = 1'b0;
    read_gate = 1'b0;
    read = add_read(1, 0, 1'b0, 1'b0, LINE_A, 2);
    read.rtype = IOCB_RTYPE_DEVICE;
    write = add_write(2, 0, 1'b0, 1'b0, LINE_B, 1, 1'b0);
    write.rtype = IOCB_RTYPE_DEVICE;
    wait_cycles(1);
    write_gate = 1'b1;
    read_gate = 1'b1;
    wait_retired(write);
    expect_true(write.writes[0].transfer_cycle > read.reads[1].transfer_cycle,
                "device_order: device write went ahead of the older read");
    eager_reads = 1'b0;
    wait_quiet();
  endtask

  // Independent lines and trackers to spare: one line per cycle each way.
  task automatic case_throughput();
    burst_item last;
    longint writes_before;
    longint reads_before;
    $display("case throughput");
    write_gate = 1'b0;
    read_gate = 1'b0;
    for (int count = 0; count < 80; count++) begin
      last = add_write(count % (IDS / 2), 0, 1'b0, 1'b0, LINE_POOL + 2 * count, 1, 1'b0);
      last.grant_latency = 0;
      void'(add_read(IDS / 2 + count % (IDS / 2), 0, 1'b0, 1'b0, LINE_POOL + 2 * count + 1, 1));
    end
    read_free_delay_max = 0;
    wait_cycles(1);
    write_gate = 1'b1;
    read_gate = 1'b1;
    wait_cycles(20);
    writes_before = write_transfers;
    reads_before = read_transfers;
    wait_cycles(40);
    expect_true(write_transfers - writes_before == 40 && read_transfers - reads_before == 40,
                $sformatf("throughput: %0d write and %0d read lines in 40 cycles",
                          write_transfers - writes_before, read_transfers - reads_before));
    read_free_delay_max = 2;
    wait_quiet();
  endtask

  // A retire is unlinked one cycle after wt_retire. A strict stream must
  // still retire on consecutive cycles through the chain, and a read
  // allocated in the cycle after its write retired must see it gone.
  task automatic case_retire_pending();
    burst_item stream;
    longint chained_before;
    bit seen_after_retire;
    $display("case retire_pending");
    stream = add_write(4, 0, 1'b0, 1'b0, LINE_A, 4, 1'b1);
    wait_handed(stream);
    wait_cycles(4);
    chained_before = chained_retires;
    stream.hold = 1'b0;
    wait_retired(stream);
    expect_true(chained_retires - chained_before == 3,
                $sformatf("retire_pending: %0d of 3 successors chained",
                          chained_retires - chained_before));
    wait_quiet();

    seen_after_retire = 1'b0;
    for (int offset = 0; offset < 4; offset++) begin
      burst_item write;
      burst_item read;
      longint retire_cycle;
      write = add_write(5, 0, 1'b0, 1'b0, LINE_B, 1, 1'b1);
      wait_handed(write);
      wait_cycles(4);
      read_gate = 1'b0;
      read = add_read(5, 0, 1'b0, 1'b0, LINE_B, 1);
      wait_cycles(1);
      read_gate = 1'b1;
      wait_cycles(offset);
      force_retire = write.writes[0];
      wait_allocated(read);
      wait_cycles(2);
      retire_cycle = write_freed_cycle[write_index(write, 0)];
      if (read.reads[0].alloc_cycle == retire_cycle + 1) seen_after_retire = 1'b1;
      wait_quiet();
    end
    expect_true(seen_after_retire,
                "retire_pending: no read allocated in the cycle after its write retired");
  endtask

  // A tagged write behind an older plain write of its ID keeps no chain to
  // a plain successor, so that successor never passes the plain write.
  task automatic case_chain_across_tags();
    burst_item first;
    burst_item plain;
    burst_item tag_write;
    burst_item last;
    $display("case chain_across_tags");
    first = add_write(3, 1, 1'b0, 1'b1, LINE_A, 1, 1'b1);
    plain = add_write(3, 2, 1'b0, 1'b0, LINE_B, 1, 1'b1);
    tag_write = add_write(3, 3, 1'b0, 1'b1, LINE_C, 1, 1'b0);
    last = add_write(3, 3, 1'b0, 1'b0, LINE_D, 1, 1'b0);
    wait_retired(tag_write);
    wait_cycles(6);
    expect_true(last.writes[0].live && plain.writes[0].live,
                "chain_across_tags: plain write passed an older plain write");
    expect_true(!wt_chain_valid[write_index(tag_write, 0)] || !tag_write.writes[0].live,
                "chain_across_tags: tag_write write chains past its ID list");
    first.hold = 1'b0;
    plain.hold = 1'b0;
    wait_quiet();
  endtask

  // A barrier long after the last write must not wait for that write.
  task automatic case_barrier_after_idle();
    burst_item write;
    burst_item barrier;
    burst_item behind;
    $display("case barrier_after_idle");
    write = add_write(1, 0, 1'b0, 1'b0, LINE_A, 1, 1'b0);
    wait_retired(write);
    wait_cycles(40);
    barrier = add_barrier(2);
    behind = add_write(2, 0, 1'b0, 1'b0, LINE_B, 1, 1'b0);
    wait_retired(behind);
    expect_true(barriers_waiting.size() == 0, "barrier_after_idle: barrier still waiting");
    wait_quiet();
  endtask

  // A read taken together with a barrier of its line does not link to the
  // tracker index offered with the barrier.
  task automatic case_barrier_with_read();
    burst_item barrier;
    burst_item read;
    burst_item behind;
    $display("case barrier_with_read");
    eager_reads = 1'b1;
    write_gate = 1'b0;
    read_gate = 1'b0;
    barrier = add_barrier(2);
    read = add_read(2, 0, 1'b0, 1'b0, 0, 1);
    behind = add_write(4, 0, 1'b0, 1'b0, 0, 1, 1'b1);
    wait_cycles(1);
    write_gate = 1'b1;
    read_gate = 1'b1;
    wait_allocated(read);
    eager_reads = 1'b0;
    expect_true(read.reads[0].transfer_cycle == barrier.handed_cycle,
                "barrier_with_read: lines not handed over together");
    expect_true(rt_may_issue[read_index(read, 0)] && rt_order_point[read_index(read, 0)],
                "barrier_with_read: read waits on the barrier's tracker index");
    behind.hold = 1'b0;
    wait_quiet();
  endtask

  // A read of another ID taken while an older write of its line is in the
  // link stage waits for that write.
  task automatic case_read_behind_link();
    burst_item write;
    burst_item read;
    $display("case read_behind_link");
    write_gate = 1'b0;
    read_gate = 1'b0;
    write = add_write(5, 0, 1'b0, 1'b0, LINE_E, 1, 1'b1);
    read = add_read(6, 0, 1'b0, 1'b0, LINE_E, 1);
    write_gate = 1'b1;
    wait_cycles(1);
    read_gate = 1'b1;
    wait_allocated(read);
    expect_true(read.reads[0].transfer_cycle == write.writes[0].transfer_cycle + 1,
                "read_behind_link: read not handed over right after the write");
    expect_true(!rt_may_issue[read_index(read, 0)],
                "read_behind_link: read passed the same-line write in the link stage");
    write.hold = 1'b0;
    wait_quiet();
  endtask

  task automatic run_retire();
    directed_knobs();
    case_retire_pending();
    case_freed_during_compare();
    case_retire_steps();
  endtask

  task automatic run_directed();
    directed_knobs();
    case_same_line();
    case_barrier();
    case_ido_streams();
    case_freed_during_compare();
    case_retire_steps();
    case_chain_rule();
    case_stamps();
    case_device_order();
    case_chain_across_tags();
    case_barrier_after_idle();
    case_barrier_with_read();
    case_read_behind_link();
    if (WRITE_TRACKERS >= 16) case_throughput();
  endtask

  task automatic run_barrier();
    directed_knobs();
    case_barrier_wait();
  endtask

  // RANDOM TRAFFIC
  task automatic random_knobs();
    write_gap_percent = $urandom_range(40, 0);
    read_gap_percent = $urandom_range(40, 0);
    write_percent = 50;
    retire_percent = $urandom_range(90, 30);
    chain_percent = 90;
    grant_latency_max = $urandom_range(30, 2);
    long_grant_percent = 2;
    read_free_delay_max = $urandom_range(20, 1);
    busy_delay = 1;
    relaxed_percent = 15;
    ido_percent = 30;
    barrier_percent = 3;
    device_percent = 5;
    skip_percent = 3;
    max_lines = 4;
    id_base = 0;
    id_count = (IDS < 4) ? IDS : 4;
    tag_count = 3;
    line_count = 12;
    lifo_free = $urandom_range(1, 0) != 0;
    write_gate = 1'b1;
    read_gate = 1'b1;
    eager_reads = 1'b0;
  endtask

  task automatic run_random(longint bursts, longint reset_at);
    random_knobs();
    $display("random traffic: %0d bursts, retire %0d%%, gaps %0d%% and %0d%%", bursts,
             retire_percent, write_gap_percent, read_gap_percent);
    bursts_left = bursts;
    generating = 1'b1;
    while (bursts_left > 0) begin
      @(negedge clk);
      if (reset_at > 0 && cycle == reset_at) begin
        $display("reset at cycle %0d", cycle);
        reset_cycles(3);
        generating = 1'b1;
      end
    end
    generating = 1'b0;
    release_all();
    wait_quiet();
  endtask

  // A write held while the acceptance count moves past it still orders later
  // reads and writes of its stream and line. The probes sit at distances
  // where a plain modulo compare of the stamps would call the write younger.
  task automatic pass_traffic(burst_item held, longint distance, int write_share);
    random_knobs();
    write_percent = write_share;
    barrier_percent = 0;
    long_grant_percent = 0;
    id_base = 1;
    id_count = (IDS - 1 < 4) ? IDS - 1 : 4;
    bursts_left = 1 << 30;
    generating = 1'b1;
    while (next_stamp - held.stamp < distance ||
           (write_share < 100 && next_read_number - held.read_number < distance))
      @(negedge clk);
    generating = 1'b0;
    while (write_bursts.size() > 0 || read_bursts.size() > 0) @(negedge clk);
    directed_knobs();
  endtask

  task automatic stamp_probe(burst_item held, longint distance, int write_share);
    burst_item stream_read;
    burst_item line_read;
    burst_item stream_write;
    pass_traffic(held, distance, write_share);
    stream_read = add_read(0, 0, 1'b0, 1'b0, LINE_B, 1);
    line_read = add_read(1, 0, 1'b0, 1'b0, LINE_A, 1);
    stream_write = add_write(0, 0, 1'b0, 1'b0, LINE_C, 1, 1'b0);
    wait_allocated(line_read);
    wait_handed(stream_write);
    wait_cycles(4);
    $display("probe at stamp distance %0d", stream_read.stamp - held.stamp);
    expect_true(!rt_order_point[read_index(stream_read, 0)], "stamp_wrap: read passed old write");
    expect_true(!rt_may_issue[read_index(line_read, 0)], "stamp_wrap: same-line read issues");
    expect_true(!wt_may_commit[write_index(stream_write, 0)], "stamp_wrap: write passed old write");
  endtask

  task automatic run_wrap();
    burst_item held;
    burst_item middle;
    burst_item younger;
    burst_item read;
    $display("case stamp_wrap");
    directed_knobs();
    held = add_write(0, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    wait_handed(held);
    stamp_probe(held, 3000, 50);
    stamp_probe(held, 7200, 50);
    held.hold = 1'b0;
    wait_quiet();

    // only reads, then only writes, pass the held write
    for (int share = 0; share <= 100; share += 100) begin
      held = add_write(0, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
      wait_handed(held);
      stamp_probe(held, 3000, share);
      held.hold = 1'b0;
      wait_quiet();
    end

    // the held write becomes the predecessor of a younger write when the
    // write between them retires, and a read finds it through that write
    held = add_write(0, 0, 1'b0, 1'b0, LINE_A, 1, 1'b1);
    middle = add_write(0, 0, 1'b1, 1'b0, LINE_B, 1, 1'b1);
    wait_handed(middle);
    pass_traffic(held, 3000, 50);
    read_gate = 1'b0;
    read = add_read(0, 0, 1'b0, 1'b0, LINE_C, 1);
    younger = add_write(0, 0, 1'b0, 1'b0, LINE_D, 1, 1'b1);
    wait_handed(younger);
    wait_cycles(3);
    force_retire = middle.writes[0];
    wait_cycles(3);
    read_gate = 1'b1;
    wait_allocated(read);
    expect_true(!rt_order_point[read_index(read, 0)], "stamp_wrap: read passed old predecessor");
    release_all();
    wait_quiet();
  endtask

  // MAIN
  initial begin
    string test;
    longint bursts;
    longint reset_at;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 3000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;

    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    next_serial = 0;
    next_name = 0;
    next_stamp = 100;
    next_read_number = 40;
    generating = 1'b0;
    bursts_left = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    directed_knobs();
    clear_environment();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "directed": run_directed();
      "wrap": run_wrap();
      "barrier": run_barrier();
      "retire": run_retire();
      "random": run_random(bursts, reset_at);
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("writes %0d reads %0d retires %0d chained %0d barriers %0d same-cycle reads %0d atomics %0d",
               write_transfers, read_transfers, retires, chained_retires, barriers_done,
               bypass_reads, atomic_reads);
      $display("PASS order_table %s, %0d checks in %0d cycles", test, checks, cycle);
    end else begin
      $display("FAIL order_table %s, %0d errors", test, errors);
    end
    $finish;
  end

  always #5 clk = ~clk;

endmodule
