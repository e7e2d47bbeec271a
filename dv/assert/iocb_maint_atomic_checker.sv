module iocb_maint_atomic_checker #(
    parameter int WRITE_TRACKERS = 128,
    parameter int READ_TRACKERS = 256,
    parameter int B_BURSTS = 128,
    parameter int WT_INDEX_WIDTH = 7,
    parameter int RT_INDEX_WIDTH = 8,
    parameter int DEV_INDEX_WIDTH = 8,
    parameter int B_INDEX_WIDTH = 7,
    parameter int RTYPE_WIDTH = 2,
    parameter logic [RTYPE_WIDTH-1:0] RTYPE_DEVICE = 2,
    parameter int BARRIERS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic wt_alloc_valid,
    input logic [WT_INDEX_WIDTH-1:0] wt_alloc_index,
    input logic [RTYPE_WIDTH-1:0] wt_alloc_rtype,
    input logic rt_alloc_valid,
    input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index,
    input logic [RTYPE_WIDTH-1:0] rt_alloc_rtype,
    input logic bar_alloc_valid,
    input logic [B_INDEX_WIDTH-1:0] bar_alloc_bidx,
    input logic [WRITE_TRACKERS-1:0] wt_busy,
    input logic wt_retire_valid,
    input logic [WT_INDEX_WIDTH-1:0] wt_retire_index,
    input logic rt_device_done_valid,
    input logic [WRITE_TRACKERS-1:0] wt_barrier_blocked,
    input logic dev_go_valid,
    input logic dev_go_write,
    input logic [DEV_INDEX_WIDTH-1:0] dev_go_index,
    input logic wt_go_valid,
    input logic [DEV_INDEX_WIDTH-1:0] wt_go_index,
    input logic rt_go_valid,
    input logic [DEV_INDEX_WIDTH-1:0] rt_go_index,
    input logic bar_bdone_valid,
    input logic [B_INDEX_WIDTH-1:0] bar_bdone_bidx,
    input logic barrier_entry_free,
    input logic device_write_staged,
    input logic device_read_staged,
    input logic device_head_done,
    input logic device_queue_empty
);

  // A barrier whose writes have all committed sends its bdone within this
  // many cycles, which covers the two register stages and a full table.
  localparam int BDONE_LATENCY = BARRIERS + 2;

  typedef struct {
    logic write;
    int   index;
  } device_access_t;

  typedef struct {
    int serial;
    int bidx;
    logic [WRITE_TRACKERS-1:0] depend;
    int clear_cycles;
  } barrier_t;

  device_access_t device_order[$];
  device_access_t device_staged[$];  // allocated last cycle, queued this cycle
  barrier_t barriers[$];
  int barrier_serial;
  int write_waits[WRITE_TRACKERS][$];
  logic [WRITE_TRACKERS-1:0] uncommitted;
  logic [WRITE_TRACKERS-1:0] just_allocated;

  function automatic logic barrier_open(int serial);
    foreach (barriers[entry]) begin
      if (barriers[entry].serial == serial) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    logic [WRITE_TRACKERS-1:0] committed_now;
    logic head_done;
    logic found;

    if (!rst_n) begin
      device_order.delete();
      device_staged.delete();
      barriers.delete();
      barrier_serial <= 0;
      uncommitted <= '0;
      just_allocated <= '0;
      for (int write = 0; write < WRITE_TRACKERS; write++) begin
        write_waits[write].delete();
      end
    end else begin

      // DEVICE ORDER
      device_head :
      assert (dev_go_valid == (device_order.size() != 0) &&
              (!dev_go_valid || (dev_go_write == device_order[0].write &&
                                 int'(dev_go_index) == device_order[0].index)))
      else
        $error(
            "%m: dev_go %0b write %0b index %0d, expected %0d queued accesses",
            dev_go_valid,
            dev_go_write,
            dev_go_index,
            device_order.size()
        );

      device_go_sides :
      assert (wt_go_valid == (dev_go_valid && dev_go_write) &&
              rt_go_valid == (dev_go_valid && !dev_go_write) &&
              wt_go_index == (dev_go_write ? dev_go_index : '0) &&
              rt_go_index == (dev_go_write ? '0 : dev_go_index))
      else
        $error(
            "%m: go registers write %0b index %0d, read %0b index %0d, head write %0b index %0d",
            wt_go_valid,
            wt_go_index,
            rt_go_valid,
            rt_go_index,
            dev_go_write,
            dev_go_index
        );

      device_read_done_at_head :
      assert (!rt_device_done_valid || (dev_go_valid && !dev_go_write))
      else $error("%m: device read completion while no device read has dev_go");

      head_done = dev_go_valid && (dev_go_write ?
          (wt_retire_valid && int'(wt_retire_index) == int'(dev_go_index)) : rt_device_done_valid);

      for (int entry = 1; entry < device_order.size(); entry++) begin
        device_write_waits_turn :
        assert (!(wt_retire_valid && device_order[entry].write &&
                  device_order[entry].index == int'(wt_retire_index)))
        else $error("%m: device write %0d completed before its turn", wt_retire_index);
      end
      foreach (device_staged[entry]) begin
        device_write_waits_queue :
        assert (!(wt_retire_valid && device_staged[entry].write &&
                  device_staged[entry].index == int'(wt_retire_index)))
        else $error("%m: device write %0d completed before it was queued", wt_retire_index);
      end

      if (head_done) begin
        void'(device_order.pop_front());
      end
      foreach (device_staged[entry]) device_order.push_back(device_staged[entry]);
      device_staged.delete();
      if (wt_alloc_valid && wt_alloc_rtype == RTYPE_DEVICE) begin
        device_staged.push_back('{write: 1'b1, index: int'(wt_alloc_index)});
      end
      if (rt_alloc_valid && rt_alloc_rtype == RTYPE_DEVICE) begin
        device_staged.push_back('{write: 1'b0, index: int'(rt_alloc_index)});
      end

      // BARRIER COMPLETION
      if (bar_bdone_valid) begin
        found = 1'b0;
        foreach (barriers[entry]) begin
          if (!found && barriers[entry].bidx == int'(bar_bdone_bidx)) begin
            found = 1'b1;
            barrier_after_writes :
            assert (barriers[entry].depend == '0)
            else
              $error(
                  "%m: barrier %0d completed with writes %h uncommitted",
                  bar_bdone_bidx,
                  barriers[entry].depend
              );
            barriers.delete(entry);
          end
        end
        barrier_known :
        assert (found)
        else $error("%m: bdone for barrier %0d that is not outstanding", bar_bdone_bidx);
      end

      barrier_not_dropped :
      assert (!bar_alloc_valid || barrier_entry_free)
      else $error("%m: barrier %0d dropped, all %0d entries busy", bar_alloc_bidx, BARRIERS);

      barrier_alone :
      assert (!(bar_alloc_valid && wt_alloc_valid))
      else $error("%m: barrier and write allocated in one cycle");

      // BLOCKED WRITES
      committed_now = uncommitted & ~just_allocated & ~wt_busy;
      for (int write = 0; write < WRITE_TRACKERS; write++) begin
        busy_after_allocation :
        assert (!just_allocated[write] || wt_busy[write])
        else $error("%m: write %0d not busy in the cycle after its allocation", write);

        if (uncommitted[write] && !just_allocated[write]) begin
          logic waiting;
          waiting = 1'b0;
          foreach (write_waits[write][position]) begin
            if (barrier_open(write_waits[write][position])) waiting = 1'b1;
          end
          blocked_matches :
          assert (wt_barrier_blocked[write] == waiting)
          else
            $error(
                "%m: write %0d blocked %0b while its barriers are %s",
                write,
                wt_barrier_blocked[write],
                waiting ? "open" : "complete"
            );

          no_commit_past_barrier :
          assert (!committed_now[write] || !waiting)
          else $error("%m: write %0d committed ahead of an open barrier", write);
        end
      end

      // BARRIER DEPENDENCIES
      foreach (barriers[entry]) begin
        barriers[entry].depend &= ~committed_now;
        if (barriers[entry].depend == '0) begin
          barriers[entry].clear_cycles++;
        end
        barrier_completes :
        assert (barriers[entry].clear_cycles <= BDONE_LATENCY)
        else
          $error(
              "%m: barrier %0d has no writes left but no bdone after %0d cycles",
              barriers[entry].bidx,
              BDONE_LATENCY
          );
      end

      if (bar_alloc_valid && barrier_entry_free) begin
        barriers.push_back('{serial: barrier_serial, bidx: int'(bar_alloc_bidx),
                           depend: uncommitted & ~committed_now, clear_cycles: 0});
        barrier_serial <= barrier_serial + 1;
      end

      // WRITE ALLOCATION
      uncommitted <= uncommitted & ~committed_now;
      just_allocated <= '0;
      if (wt_alloc_valid) begin
        uncommitted[wt_alloc_index] <= 1'b1;
        just_allocated[wt_alloc_index] <= 1'b1;
        write_waits[wt_alloc_index].delete();
        foreach (barriers[entry]) begin
          write_waits[wt_alloc_index].push_back(barriers[entry].serial);
        end
      end
    end
  end

  // DEVICE HANDOVER
  // An allocation waits one cycle in its register before it is queued. These
  // cover it reaching the head in the cycle the old head completes.
  device_write_at_head_done : cover property (@(posedge clk)
      rst_n && device_write_staged && device_head_done && device_queue_empty);
  device_read_at_head_done : cover property (@(posedge clk)
      rst_n && device_read_staged && !device_write_staged && device_head_done && device_queue_empty);

endmodule

bind iocb_maint_atomic iocb_maint_atomic_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS),
    .B_BURSTS(B_BURSTS),
    .WT_INDEX_WIDTH(WT_INDEX_WIDTH),
    .RT_INDEX_WIDTH(RT_INDEX_WIDTH),
    .DEV_INDEX_WIDTH(DEV_INDEX_WIDTH),
    .B_INDEX_WIDTH(B_INDEX_WIDTH),
    .RTYPE_WIDTH(IOCB_RTYPE_WIDTH),
    .RTYPE_DEVICE(IOCB_RTYPE_DEVICE),
    .BARRIERS(BARRIERS)
) u_maint_atomic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_alloc_rtype(wt_alloc_rtype),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_index(rt_alloc_index),
    .rt_alloc_rtype(rt_alloc_rtype),
    .bar_alloc_valid(bar_alloc_valid),
    .bar_alloc_bidx(bar_alloc_bidx),
    .wt_busy(wt_busy),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .rt_device_done_valid(rt_device_done_valid),
    .wt_barrier_blocked(wt_barrier_blocked),
    .dev_go_valid(head_valid_reg),
    .dev_go_write(head_write_reg),
    .dev_go_index(head_index_reg),
    .wt_go_valid(wt_go_valid),
    .wt_go_index(wt_go_index),
    .rt_go_valid(rt_go_valid),
    .rt_go_index(rt_go_index),
    .bar_bdone_valid(bar_bdone_valid),
    .bar_bdone_bidx(bar_bdone_bidx),
    .barrier_entry_free(entry_free),
    .device_write_staged(write_device_reg),
    .device_read_staged(read_device_reg),
    .device_head_done(head_done),
    .device_queue_empty(queue_empty)
);
