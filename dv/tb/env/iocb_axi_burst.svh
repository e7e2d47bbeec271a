class iocb_line_op;
  bit [41:0]  line;
  bit [63:0]  mask;                     // bytes the beats cover or write
  bit [511:0] data;
  int         first_beat;
  int         beats;
endclass

class iocb_axi_burst;
  static int  next_serial;

  int         serial;
  bit         is_write;
  int         id;
  bit [47:0]  addr;
  int         len;
  int         size;
  int         burst = IOCB_BURST_INCR;
  bit [15:0]  tag;
  bit         relaxed;
  bit         ido;
  bit         poison;
  bit         nosnoop;
  bit [3:0]   opcode;
  int         bus_bytes;
  bit [511:0] wdata[$];
  bit [63:0]  wstrb[$];
  int         w_lead;                   // W may start before AW when set
  bit         w_hold;                   // W waits while set

  // Filled at acceptance
  longint     accept_order;
  int         accept_cycle;
  iocb_line_op ops[$];

  // Filled by the scoreboard
  bit         done;                     // B seen, or the last R beat
  bit [511:0] line_data[$];             // read data of each line operation, by line offset

  function new(bit is_write, int bus_bytes);
    this.is_write = is_write;
    this.bus_bytes = bus_bytes;
    serial = next_serial++;
  endfunction

  function bit [23:0] user();
    return {opcode, nosnoop, poison, ido, relaxed, tag};
  endfunction

  function int size_bytes();
    return 1 << size;
  endfunction

  function bit [47:0] beat_address(int beat);
    bit [47:0] aligned = addr & ~48'(size_bytes() - 1);
    bit [47:0] container;
    bit [47:0] wrap_base;
    bit [47:0] next;
    if (burst == IOCB_BURST_FIXED) return addr;
    if (beat == 0) return addr;
    next = aligned + 48'(beat * size_bytes());
    if (burst == IOCB_BURST_WRAP && wrap_length_legal()) begin
      container = 48'(size_bytes() * (len + 1));
      wrap_base = addr & ~(container - 1);
      if (next >= wrap_base + container) next -= container;
    end
    return next;
  endfunction

  function bit wrap_length_legal();
    return len == 1 || len == 3 || len == 7 || len == 15;
  endfunction

  // Active lanes of a beat, low and high inclusive.
  function void beat_lanes(int beat, output int low, output int high);
    bit [47:0] address = beat_address(beat);
    bit [47:0] aligned = address & ~48'(size_bytes() - 1);
    low = int'(address % bus_bytes);
    high = int'(aligned % bus_bytes) + size_bytes() - 1;
    if (high >= bus_bytes) high = bus_bytes - 1;
  endfunction

  function bit [47:0] lane_address(int beat, int lane);
    bit [47:0] base = beat_address(beat) & ~48'(bus_bytes - 1);
    return base + 48'(lane);
  endfunction

  function bit crosses_page();
    bit [47:0] last;
    if (burst != IOCB_BURST_INCR) return 0;
    last = (addr & ~48'(size_bytes() - 1)) + 48'((len + 1) * size_bytes()) - 1;
    return last[47:12] != addr[47:12];
  endfunction

  // Split into line operations in beat order, one per run of beats in a line.
  function void split();
    ops.delete();
    for (int beat = 0; beat <= len; beat++) begin
      int low;
      int high;
      bit [41:0] line = beat_address(beat) >> 6;
      if (ops.size() == 0 || ops[$].line != line || burst == IOCB_BURST_FIXED) begin
        iocb_line_op op = new();
        op.line = line;
        op.first_beat = beat;
        ops.push_back(op);
      end
      ops[$].beats++;
      beat_lanes(beat, low, high);
      for (int lane = low; lane <= high; lane++) begin
        bit [5:0] offset = lane_address(beat, lane) % 64;
        if (!is_write) begin
          ops[$].mask[offset] = 1'b1;
        end else if (wstrb[beat][lane]) begin
          ops[$].mask[offset] = 1'b1;
          ops[$].data[8*offset+:8] = wdata[beat][8*lane+:8];
        end
      end
    end
  endfunction

  // Random payload with strobes only on active lanes.
  function void fill(int strobe_percent);
    wdata.delete();
    wstrb.delete();
    for (int beat = 0; beat <= len; beat++) begin
      bit [511:0] value;
      bit [63:0]  strobes;
      int low;
      int high;
      for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom();
      beat_lanes(beat, low, high);
      for (int lane = low; lane <= high; lane++)
        strobes[lane] = strobe_percent >= 100 || int'($urandom_range(99, 0)) < strobe_percent;
      wdata.push_back(value);
      wstrb.push_back(strobes);
    end
  endfunction

  function string describe();
    return $sformatf("%s#%0d id %0h addr %h len %0d size %0d burst %0d user %h",
                     is_write ? "AW" : "AR", serial, id, addr, len, size, burst, user());
  endfunction
endclass
