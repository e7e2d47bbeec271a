// Device access order and barriers.
module iocb_maint_atomic #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_rtype,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_rtype,
    bar_alloc_valid,
    bar_alloc_bidx,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    rt_device_done_valid,
    wt_barrier_blocked,
    dev_go_write,
    wt_go_valid,
    wt_go_index,
    rt_go_valid,
    rt_go_index,
    bar_bdone_valid,
    bar_bdone_bidx
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;
  localparam DEVICE_DEPTH = WRITE_TRACKERS + READ_TRACKERS;
  localparam POINTER_WIDTH = $clog2(DEVICE_DEPTH);
  localparam COUNT_WIDTH = $clog2(DEVICE_DEPTH + 1);
  localparam ENTRY_WIDTH = DEV_INDEX_WIDTH + 1;
  localparam integer LAST_ENTRY = DEVICE_DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_SLOT = LAST_ENTRY[POINTER_WIDTH-1:0];
  localparam BARRIERS = 4;
  localparam BARRIER_INDEX_WIDTH = $clog2(BARRIERS);

  input wire clk;
  input wire rst_n;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire bar_alloc_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire rt_device_done_valid;
  output wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  output wire dev_go_write;
  output wire wt_go_valid;
  output wire [DEV_INDEX_WIDTH-1:0] wt_go_index;
  output wire rt_go_valid;
  output wire [DEV_INDEX_WIDTH-1:0] rt_go_index;
  output wire bar_bdone_valid;
  output wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;

  // DEVICE ALLOCATIONS
  // Device allocations are registered before they are queued, which takes
  // the ordering table's allocation decision off the queue write enables.
  // A device access gets its go one cycle later than it is allocated.
  reg write_device_reg;
  reg read_device_reg;
  reg [WT_INDEX_WIDTH-1:0] write_index_reg;
  reg [RT_INDEX_WIDTH-1:0] read_index_reg;
  reg [DEV_INDEX_WIDTH-1:0] write_index_wide;
  reg [DEV_INDEX_WIDTH-1:0] read_index_wide;
  reg first_valid;
  reg [ENTRY_WIDTH-1:0] first_entry;
  reg second_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_device_reg <= 1'b0;
      read_device_reg  <= 1'b0;
      write_index_reg  <= {WT_INDEX_WIDTH{1'b0}};
      read_index_reg   <= {RT_INDEX_WIDTH{1'b0}};
    end else begin
      write_device_reg <= wt_alloc_valid && wt_alloc_rtype == IOCB_RTYPE_DEVICE;
      read_device_reg  <= rt_alloc_valid && rt_alloc_rtype == IOCB_RTYPE_DEVICE;
      write_index_reg  <= wt_alloc_index;
      read_index_reg   <= rt_alloc_index;
    end
  end

  // A write and a read allocated in the same cycle are queued write first,
  // because an AW accepted with an AR in one cycle is the older of the two.
  always @* begin
    write_index_wide = {DEV_INDEX_WIDTH{1'b0}};
    write_index_wide[WT_INDEX_WIDTH-1:0] = write_index_reg;
    read_index_wide = {DEV_INDEX_WIDTH{1'b0}};
    read_index_wide[RT_INDEX_WIDTH-1:0] = read_index_reg;

    first_valid = write_device_reg || read_device_reg;
    first_entry = write_device_reg ? {1'b1, write_index_wide} : {1'b0, read_index_wide};
    second_valid = write_device_reg && read_device_reg;
  end

  // DEVICE HEAD
  reg head_valid_reg;
  reg head_valid_next;
  reg head_write_reg;
  reg head_write_next;
  reg [DEV_INDEX_WIDTH-1:0] head_index_reg;
  reg [DEV_INDEX_WIDTH-1:0] head_index_next;
  wire head_done;
  wire head_open;

  assign head_done = head_valid_reg && (head_write_reg ?
      (wt_retire_valid && wt_retire_index == head_index_reg[WT_INDEX_WIDTH-1:0]) :
      rt_device_done_valid);
  assign head_open = !head_valid_reg || head_done;

  // DEVICE QUEUE
  reg [ENTRY_WIDTH-1:0] queue_reg[0:DEVICE_DEPTH-1];
  reg [POINTER_WIDTH-1:0] write_pointer_reg;
  reg [POINTER_WIDTH-1:0] read_pointer_reg;
  reg [COUNT_WIDTH-1:0] count_reg;
  wire queue_empty;
  wire load_from_queue;
  wire load_incoming;
  wire pop;
  wire [ENTRY_WIDTH-1:0] queue_head;
  wire [POINTER_WIDTH-1:0] write_pointer_plus_one;
  wire [POINTER_WIDTH-1:0] write_pointer_plus_two;
  wire [POINTER_WIDTH-1:0] read_pointer_plus_one;
  reg [COUNT_WIDTH-1:0] count_next;

  assign queue_empty = count_reg == {COUNT_WIDTH{1'b0}};
  assign queue_head = queue_reg[read_pointer_reg];
  assign load_from_queue = head_open && !queue_empty;
  assign load_incoming = head_open && queue_empty && first_valid;

  // Every device allocation is written to the queue, and one that goes
  // straight to an open head is popped in the same cycle. This keeps the
  // write enables of the queue off the head's completion.
  assign pop = load_from_queue || load_incoming;

  assign write_pointer_plus_one = (write_pointer_reg == LAST_SLOT) ?
      {POINTER_WIDTH{1'b0}} : write_pointer_reg + 1'b1;
  assign write_pointer_plus_two = (write_pointer_plus_one == LAST_SLOT) ?
      {POINTER_WIDTH{1'b0}} : write_pointer_plus_one + 1'b1;
  assign read_pointer_plus_one = (read_pointer_reg == LAST_SLOT) ?
      {POINTER_WIDTH{1'b0}} : read_pointer_reg + 1'b1;

  always @* begin
    count_next = count_reg;
    if (first_valid) begin
      count_next = count_next + 1'b1;
    end
    if (second_valid) begin
      count_next = count_next + 1'b1;
    end
    if (pop) begin
      count_next = count_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg <= {POINTER_WIDTH{1'b0}};
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
      if (second_valid) begin
        write_pointer_reg <= write_pointer_plus_two;
      end else if (first_valid) begin
        write_pointer_reg <= write_pointer_plus_one;
      end
      if (pop) begin
        read_pointer_reg <= read_pointer_plus_one;
      end
    end
  end

  // SLOT WRITES
  // Each group of 16 slots takes an allocation from its own copy of the
  // device flags and indices, so no flop drives the write of every slot.
  // The copies are kept iocb_copy_reg instances, because synthesis would
  // merge plain flops with equal inputs back into one register.
  localparam GROUP_SLOTS = 16;
  localparam QUEUE_GROUPS = (DEVICE_DEPTH + GROUP_SLOTS - 1) / GROUP_SLOTS;

  wire [QUEUE_GROUPS-1:0] group_write_device_reg;
  wire [QUEUE_GROUPS-1:0] group_read_device_reg;
  wire [QUEUE_GROUPS*WT_INDEX_WIDTH-1:0] group_write_index_reg;
  wire [QUEUE_GROUPS*RT_INDEX_WIDTH-1:0] group_read_index_reg;

  genvar group;
  genvar slot;

  generate
    for (group = 0; group < QUEUE_GROUPS; group = group + 1) begin : g_queue_group
      iocb_copy_reg #(
          .WIDTH(2),
          .RESET(1)
      ) u_flag_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({wt_alloc_valid && wt_alloc_rtype == IOCB_RTYPE_DEVICE,
              rt_alloc_valid && rt_alloc_rtype == IOCB_RTYPE_DEVICE}),
          .q({group_write_device_reg[group], group_read_device_reg[group]})
      );

      iocb_copy_reg #(
          .WIDTH(WT_INDEX_WIDTH + RT_INDEX_WIDTH),
          .RESET(0)
      ) u_index_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({wt_alloc_index, rt_alloc_index}),
          .q({group_write_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH],
              group_read_index_reg[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH]})
      );
    end

    for (slot = 0; slot < DEVICE_DEPTH; slot = slot + 1) begin : g_slot
      localparam GROUP = slot / GROUP_SLOTS;
      localparam [POINTER_WIDTH-1:0] SLOT_INDEX = slot;
      wire write_device;
      wire read_device;
      reg [DEV_INDEX_WIDTH-1:0] write_index;
      reg [DEV_INDEX_WIDTH-1:0] read_index;

      assign write_device = group_write_device_reg[GROUP];
      assign read_device = group_read_device_reg[GROUP];

      always @* begin
        write_index = {DEV_INDEX_WIDTH{1'b0}};
        write_index[WT_INDEX_WIDTH-1:0] = group_write_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        read_index = {DEV_INDEX_WIDTH{1'b0}};
        read_index[RT_INDEX_WIDTH-1:0] = group_read_index_reg[GROUP*RT_INDEX_WIDTH+:RT_INDEX_WIDTH];
      end

      // A write and a read of one cycle take two slots, write first.
      always @(posedge clk) begin
        if ((write_device || read_device) && write_pointer_reg == SLOT_INDEX) begin
          queue_reg[slot] <= write_device ? {1'b1, write_index} : {1'b0, read_index};
        end else if (write_device && read_device && write_pointer_plus_one == SLOT_INDEX) begin
          queue_reg[slot] <= {1'b0, read_index};
        end
      end
    end
  endgenerate

  always @* begin
    head_valid_next = head_valid_reg;
    head_write_next = head_write_reg;
    head_index_next = head_index_reg;
    if (load_from_queue) begin
      head_valid_next = 1'b1;
      {head_write_next, head_index_next} = queue_head;
    end else if (load_incoming) begin
      head_valid_next = 1'b1;
      {head_write_next, head_index_next} = first_entry;
    end else if (head_done) begin
      head_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      head_write_reg <= 1'b0;
      head_index_reg <= {DEV_INDEX_WIDTH{1'b0}};
    end else begin
      head_valid_reg <= head_valid_next;
      head_write_reg <= head_write_next;
      head_index_reg <= head_index_next;
    end
  end

  // DEVICE GO
  // The write and read trackers each get a go register of their own, so the
  // index that selects in every tracker is not driven from one flop. A go
  // register holds zero while the head belongs to the other side.
  reg wt_go_valid_reg;
  reg rt_go_valid_reg;
  reg [DEV_INDEX_WIDTH-1:0] wt_go_index_reg;
  reg [DEV_INDEX_WIDTH-1:0] rt_go_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wt_go_valid_reg <= 1'b0;
      rt_go_valid_reg <= 1'b0;
      wt_go_index_reg <= {DEV_INDEX_WIDTH{1'b0}};
      rt_go_index_reg <= {DEV_INDEX_WIDTH{1'b0}};
    end else begin
      wt_go_valid_reg <= head_valid_next && head_write_next;
      rt_go_valid_reg <= head_valid_next && !head_write_next;
      wt_go_index_reg <= head_write_next ? head_index_next : {DEV_INDEX_WIDTH{1'b0}};
      rt_go_index_reg <= head_write_next ? {DEV_INDEX_WIDTH{1'b0}} : head_index_next;
    end
  end

  assign wt_go_valid  = wt_go_valid_reg;
  assign wt_go_index  = wt_go_index_reg;
  assign rt_go_valid  = rt_go_valid_reg;
  assign rt_go_index  = rt_go_index_reg;
  assign dev_go_write = head_write_reg;

  // BARRIER TABLE
  reg [BARRIERS-1:0] barrier_valid_reg;
  reg [BARRIERS-1:0] barrier_clear_reg;  // dependency vector empty
  reg [B_INDEX_WIDTH-1:0] barrier_bidx_reg[0:BARRIERS-1];
  reg [WRITE_TRACKERS-1:0] barrier_depend_reg[0:BARRIERS-1];
  wire [BARRIERS-1:0] done_pick;
  wire done_valid;
  wire [BARRIER_INDEX_WIDTH-1:0] done_index;
  wire [BARRIERS-1:0] alloc_pick;
  wire entry_free;
  wire [BARRIERS-1:0] barrier_alloc;

  iocb_priority_picker #(
      .N(BARRIERS)
  ) u_done_picker (
      .request(barrier_valid_reg & barrier_clear_reg),
      .grant  (done_pick),
      .valid  (done_valid)
  );

  iocb_onehot_encoder #(
      .N(BARRIERS)
  ) u_done_encoder (
      .onehot(done_pick),
      .index (done_index)
  );

  iocb_priority_picker #(
      .N(BARRIERS)
  ) u_alloc_picker (
      .request(~barrier_valid_reg),
      .grant  (alloc_pick),
      .valid  (entry_free)
  );

  // With all four entries busy a new barrier is dropped, because bar_alloc
  // has no ready. The ordering table must hold barriers back before that.
  assign barrier_alloc = alloc_pick & {BARRIERS{bar_alloc_valid && entry_free}};

  genvar barrier;
  generate
    for (barrier = 0; barrier < BARRIERS; barrier = barrier + 1) begin : g_barrier
      wire [WRITE_TRACKERS-1:0] depend_next;

      assign depend_next = barrier_alloc[barrier] ? wt_busy : (barrier_depend_reg[barrier] & wt_busy);

      always @(posedge clk) begin
        if (!rst_n) begin
          barrier_valid_reg[barrier]  <= 1'b0;
          barrier_clear_reg[barrier]  <= 1'b0;
          barrier_depend_reg[barrier] <= {WRITE_TRACKERS{1'b0}};
          barrier_bidx_reg[barrier]   <= {B_INDEX_WIDTH{1'b0}};
        end else begin
          barrier_depend_reg[barrier] <= depend_next;
          barrier_clear_reg[barrier]  <= ~|depend_next;
          if (barrier_alloc[barrier]) begin
            barrier_valid_reg[barrier] <= 1'b1;
            barrier_bidx_reg[barrier]  <= bar_alloc_bidx;
          end else if (done_pick[barrier]) begin
            barrier_valid_reg[barrier] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // BARRIER COMPLETION
  reg bdone_valid_reg;
  reg [B_INDEX_WIDTH-1:0] bdone_bidx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bdone_valid_reg <= 1'b0;
      bdone_bidx_reg  <= {B_INDEX_WIDTH{1'b0}};
    end else begin
      bdone_valid_reg <= done_valid;
      if (done_valid) begin
        bdone_bidx_reg <= barrier_bidx_reg[done_index];
      end
    end
  end

  assign bar_bdone_valid = bdone_valid_reg;
  assign bar_bdone_bidx  = bdone_bidx_reg;

  // BLOCKED WRITES
  // Each write keeps the set of barriers that were incomplete when it was
  // allocated. A barrier leaves every set in the cycle its bdone is sent.
  reg  [BARRIERS-1:0] write_wait_reg[0:WRITE_TRACKERS-1];
  wire [BARRIERS-1:0] still_open;

  assign still_open = barrier_valid_reg & ~done_pick;

  genvar write;
  generate
    for (write = 0; write < WRITE_TRACKERS; write = write + 1) begin : g_write
      always @(posedge clk) begin
        if (!rst_n) begin
          write_wait_reg[write] <= {BARRIERS{1'b0}};
        end else if (wt_alloc_valid && wt_alloc_index == write) begin
          write_wait_reg[write] <= still_open;
        end else begin
          write_wait_reg[write] <= write_wait_reg[write] & ~done_pick;
        end
      end

      assign wt_barrier_blocked[write] = |write_wait_reg[write];
    end
  endgenerate

endmodule
