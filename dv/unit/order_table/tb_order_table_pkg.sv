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

    function bit on_stream(write_record older, int id, int tag, bit ido);
      return older.id == id && (!ido || older.tag == tag);
    endfunction

    function void add_write(write_record write);
      write.live = 1;
      writes.push_back(write);
    endfunction

    function void retire(write_record write);
      foreach (writes[position]) begin
        if (writes[position] == write) begin
          writes.delete(position);
          break;
        end
      end
      write.live = 0;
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
