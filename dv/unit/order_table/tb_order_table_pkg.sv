package tb_order_table_pkg;

  `include "iocb_defs.vh"

  typedef class write_record;
  typedef class read_record;

  class burst_item;
    int name;
    bit write;
    bit barrier;
    longint stamp;  // acceptance count, never wraps
    longint read_number;  // own AR number, or that of the last AR before a write
    int id;
    int tag;
    bit relaxed;
    bit ido;
    bit poison;
    bit nosnoop;
    bit [IOCB_RTYPE_WIDTH-1:0] rtype;
    bit [IOCB_OPCODE_WIDTH-1:0] opcode;
    longint lines[$];
    int handed;  // lines transferred so far
    int presented;  // lines given to the line register model
    longint handed_cycle;  // transfer cycle of the latest line
    bit hold;  // ownership is not granted while set
    int grant_latency;
    int buffer_index;  // B or R burst record
    write_record writes[$];
    read_record reads[$];
  endclass

  class write_record;
    int serial;
    int index;
    burst_item source;
    int id;
    int tag;
    bit ido;
    bit relaxed;
    longint line;
    longint stamp;
    longint transfer_cycle;
    longint busy_cycle;  // first cycle with its wt_busy bit set
    bit live;
    longint retire_cycle;
    int grant_latency;
    longint request_cycle;
  endclass

  class read_record;
    int serial;
    int index;
    burst_item source;
    int id;
    int tag;
    bit ido;
    bit relaxed;
    longint line;
    longint stamp;
    longint transfer_cycle;
    longint alloc_cycle;
    longint free_cycle;
    write_record waits_for[$];  // older writes of its stream
    write_record line_after[$];  // older writes to its line
  endclass

  class barrier_record;
    burst_item source;
    longint alloc_cycle;
    write_record earlier[$];  // writes handed over before the barrier
    write_record waits_for[$];  // busy when the barrier was allocated
  endclass

  // Ordering rules, in acceptance order of the live writes.
  class order_model;
    write_record writes[$];  // live, oldest first
    write_record recent[$];  // retired, still shown by the registered outputs

    function bit on_stream(write_record older, int id, int tag, bit ido);
      return older.id == id && (!ido || older.tag == tag);
    endfunction

    function void add_write(write_record write);
      write.live = 1;
      writes.push_back(write);
    endfunction

    function void retire(write_record write, longint now);
      foreach (writes[position]) begin
        if (writes[position] == write) begin
          writes.delete(position);
          break;
        end
      end
      write.live = 0;
      write.retire_cycle = now;
      recent.push_back(write);
      while (recent.size() > 0 && recent[0].retire_cycle < now - 4) void'(recent.pop_front());
    endfunction

    // A retire shows in the registered outputs one cycle after its unlink.
    // A write counts here while it is live or retired at or after horizon.
    function bit shown(write_record write, longint horizon);
      return write.live || write.retire_cycle >= horizon;
    endfunction

    function void visible(longint horizon, ref write_record view[$]);
      view.delete();
      foreach (writes[position]) view.push_back(writes[position]);
      foreach (recent[position]) begin
        if (recent[position].retire_cycle >= horizon) view.push_back(recent[position]);
      end
      view.sort(item) with (item.serial);
    endfunction

    function bit may_request_at(write_record write, longint horizon);
      write_record view[$];
      visible(horizon, view);
      foreach (view[position]) begin
        if (view[position] == write) return 1;
        if (view[position].line == write.line) return 0;
      end
      return 0;
    endfunction

    function bit may_commit_at(write_record write, longint horizon);
      write_record view[$];
      if (write.relaxed) return 1;
      visible(horizon, view);
      foreach (view[position]) begin
        if (view[position] == write) return 1;
        if (on_stream(view[position], write.id, write.tag, write.ido)) return 0;
      end
      return 0;
    endfunction

    function bit may_issue_at(read_record read, longint horizon);
      foreach (read.line_after[position]) begin
        if (shown(read.line_after[position], horizon)) return 0;
      end
      return 1;
    endfunction

    function bit order_point_at(read_record read, longint horizon);
      if (read.relaxed) return 1;
      foreach (read.waits_for[position]) begin
        if (shown(read.waits_for[position], horizon)) return 0;
      end
      return 1;
    endfunction

    // Every write or atomic to the same line that is older must be gone.
    function bit may_request(write_record write);
      foreach (writes[position]) begin
        if (writes[position] == write) return 1;
        if (writes[position].line == write.line) return 0;
      end
      return 0;
    endfunction

    // A relaxed write waits for nobody. Others wait for every older write of
    // their ID, or of their ID and tag with ID-based ordering.
    function bit may_commit(write_record write);
      if (write.relaxed) return 1;
      foreach (writes[position]) begin
        if (writes[position] == write) return 1;
        if (on_stream(writes[position], write.id, write.tag, write.ido)) return 0;
      end
      return 0;
    endfunction

    // A successor may commit right after the given write commits when that
    // write is the only older one on the successor's stream.
    function write_record chain_source(write_record successor);
      write_record only;
      int count;
      if (successor.relaxed) return null;
      count = 0;
      only = null;
      foreach (writes[position]) begin
        if (writes[position] == successor) break;
        if (on_stream(writes[position], successor.id, successor.tag, successor.ido)) begin
          count++;
          only = writes[position];
        end
      end
      return (count == 1) ? only : null;
    endfunction

    // A read depends on the live writes accepted before it.
    function void add_read(read_record read);
      foreach (writes[position]) begin
        if (writes[position].stamp < read.stamp) begin
          if (on_stream(writes[position], read.id, read.tag, read.ido)) begin
            read.waits_for.push_back(writes[position]);
          end
          if (writes[position].line == read.line) begin
            read.line_after.push_back(writes[position]);
          end
        end
      end
    endfunction

    function bit may_issue(read_record read);
      foreach (read.line_after[position]) begin
        if (read.line_after[position].live) return 0;
      end
      return 1;
    endfunction

    function bit order_point(read_record read);
      if (read.relaxed) return 1;
      foreach (read.waits_for[position]) begin
        if (read.waits_for[position].live) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
