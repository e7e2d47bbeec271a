// Open reads of each new write's line, and the records that hold those writes back.
module iocb_read_tracker_hold #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    wkey_load,
    wkey_id,
    wkey_line,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_opcode,
    wt_alloc_rtype,
    rline_valid,
    rline_ready,
    rline_id,
    rline_line,
    rline_opcode,
    rline_rtype,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_id,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    id_flat,
    line_flat,
    device,
    open,
    rt_hold_valid,
    rt_hold_index,
    wt_hold_query_valid,
    wt_hold_query_index,
    rt_hold_clear_valid,
    rt_hold_clear_index
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam GROUP_ROWS = 16;
  localparam GROUPS = (READ_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;
  localparam KEY_WIDTH = ID_WIDTH + LINE_ADDR_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire wkey_load;
  input wire [ID_WIDTH-1:0] wkey_id;  // of the write in T from the next edge
  input wire [LINE_ADDR_WIDTH-1:0] wkey_line;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire rline_valid;
  input wire rline_ready;
  input wire [ID_WIDTH-1:0] rline_id;
  input wire [LINE_ADDR_WIDTH-1:0] rline_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] rline_rtype;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [ID_WIDTH-1:0] rt_alloc_id;
  input wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire [READ_TRACKERS*ID_WIDTH-1:0] id_flat;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [READ_TRACKERS-1:0] device;  // holds writes of every ID
  input wire [READ_TRACKERS-1:0] open;  // busy read without its final data
  output wire rt_hold_valid;
  output wire [WT_INDEX_WIDTH-1:0] rt_hold_index;
  input wire wt_hold_query_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_hold_query_index;
  output wire rt_hold_clear_valid;
  output wire [WT_INDEX_WIDTH-1:0] rt_hold_clear_index;

  // CLASSES
  function automatic open_kind;
    input [IOCB_OPCODE_WIDTH-1:0] opcode;
    begin
      open_kind = (opcode == IOCB_AXOP_NORMAL) | (opcode == IOCB_AXOP_CLEAN) |
          (opcode == IOCB_AXOP_INVALIDATE);
    end
  endfunction

  // A device read holds a write of its line whatever the IDs. After a region
  // change the home can hold it by H4 behind a coherent write, and the device
  // order would then wait for that write.
  function automatic key_match;
    input [KEY_WIDTH-1:0] read_key;
    input read_device;
    input [KEY_WIDTH-1:0] write_key;
    begin
      key_match = (read_key[LINE_ADDR_WIDTH-1:0] == write_key[LINE_ADDR_WIDTH-1:0]) &
          (read_device | (read_key[KEY_WIDTH-1:LINE_ADDR_WIDTH] ==
           write_key[KEY_WIDTH-1:LINE_ADDR_WIDTH]));
    end
  endfunction

  wire write_takes;
  wire alloc_open;
  wire read_leaves;

  assign write_takes = wt_alloc_valid & (wt_alloc_opcode == IOCB_AXOP_NORMAL) &
      (wt_alloc_rtype != IOCB_RTYPE_DEVICE);
  assign alloc_open = rt_alloc_valid & open_kind(rt_alloc_opcode);
  assign read_leaves = rt_alloc_valid & ~iocb_is_atomic(rt_alloc_opcode);

  // WRITE IN L
  reg take_reg;
  reg [WT_INDEX_WIDTH-1:0] write_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg <= 1'b0;
    end else begin
      take_reg <= write_takes;
    end
  end

  always @(posedge clk) begin
    write_index_reg <= wt_alloc_index;
  end

  // READ IN THE LINK STAGE
  // The ordering table keeps a read taken in T until a read tracker is free,
  // for as long as that takes. It is compared from the cycle after T, and the
  // first write that hits it is kept here until its allocation.
  reg link_valid_reg;
  reg link_open_reg;
  reg link_device_reg;
  reg [KEY_WIDTH-1:0] link_key_reg;
  reg left_reg;  // the read left the link stage in the previous cycle
  reg link_record_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] link_record_index_reg;
  wire link_take;
  wire link_hit;
  wire link_record_set;

  assign link_take = rline_valid & rline_ready;
  assign link_record_set = take_reg & link_hit & ~left_reg & ~link_record_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid_reg <= 1'b0;
      left_reg <= 1'b0;
      link_record_valid_reg <= 1'b0;
    end else begin
      link_valid_reg <= link_take | (link_valid_reg & ~read_leaves);
      left_reg <= read_leaves;
      link_record_valid_reg <= ~read_leaves & (link_record_valid_reg | link_record_set);
    end
  end

  always @(posedge clk) begin
    if (link_take) begin
      link_open_reg <= open_kind(rline_opcode);
      link_device_reg <= rline_rtype == IOCB_RTYPE_DEVICE;
      link_key_reg  <= {rline_id, rline_line};
    end
    if (link_record_set) begin
      link_record_index_reg <= write_index_reg;
    end
  end

  // The record of the read in L goes with its allocation into the entry,
  // including a record made in the cycle it leaves.
  wire carried_valid;
  wire [WT_INDEX_WIDTH-1:0] carried_index;

  assign carried_valid = alloc_open & (link_record_valid_reg | link_record_set);
  assign carried_index = link_record_valid_reg ? link_record_index_reg : write_index_reg;

  // GROUP COPIES AND COMPARES
  // The read in A has no key in the entries yet, and the read in L is not in
  // the entries at all, so each group compares both with its key copy.
  wire [GROUPS*KEY_WIDTH-1:0] key_copy;
  wire [GROUPS-1:0] take_copy;
  wire [GROUPS*WT_INDEX_WIDTH-1:0] write_index_copy;
  wire [GROUPS-1:0] staged_valid_copy;
  wire [GROUPS*RT_INDEX_WIDTH-1:0] staged_index_copy;
  wire [GROUPS-1:0] carried_valid_copy;
  wire [GROUPS*WT_INDEX_WIDTH-1:0] carried_index_copy;
  wire [GROUPS-1:0] query_valid_copy;
  wire [GROUPS*WT_INDEX_WIDTH-1:0] query_index_copy;
  reg [GROUPS-1:0] staged_hit_reg;
  reg [GROUPS*RT_INDEX_WIDTH-1:0] staged_index_reg;
  reg [GROUPS-1:0] incoming_hit_reg;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [KEY_WIDTH-1:0] key;
      wire [KEY_WIDTH-1:0] staged_key;
      wire staged_device;

      iocb_copy_reg #(
          .WIDTH(KEY_WIDTH)
      ) u_key_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(wkey_load),
          .d({wkey_id, wkey_line}),
          .q(key)
      );

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_take_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(write_takes),
          .q(take_copy[group])
      );

      iocb_copy_reg #(
          .WIDTH(WT_INDEX_WIDTH)
      ) u_write_index_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(wt_alloc_index),
          .q(write_index_copy[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH])
      );

      iocb_copy_reg #(
          .WIDTH(2),
          .RESET(1)
      ) u_staged_valid_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({alloc_open, carried_valid}),
          .q({staged_valid_copy[group], carried_valid_copy[group]})
      );

      iocb_copy_reg #(
          .WIDTH(RT_INDEX_WIDTH + KEY_WIDTH + 1 + WT_INDEX_WIDTH)
      ) u_staged_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({
            rt_alloc_index,
            rt_alloc_id,
            rt_alloc_line,
            rt_alloc_rtype == IOCB_RTYPE_DEVICE,
            carried_index
          }),
          .q({
            staged_index_copy[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH],
            staged_key,
            staged_device,
            carried_index_copy[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]
          })
      );

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_query_valid_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(wt_hold_query_valid),
          .q(query_valid_copy[group])
      );

      iocb_copy_reg #(
          .WIDTH(WT_INDEX_WIDTH)
      ) u_query_index_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(wt_hold_query_index),
          .q(query_index_copy[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH])
      );

      assign key_copy[group*KEY_WIDTH+:KEY_WIDTH] = key;

      always @(posedge clk) begin
        if (!rst_n) begin
          staged_hit_reg[group] <= 1'b0;
          incoming_hit_reg[group] <= 1'b0;
        end else begin
          staged_hit_reg[group] <= staged_valid_copy[group] &
              key_match(staged_key, staged_device, key);
          incoming_hit_reg[group] <= link_valid_reg & link_open_reg &
              key_match(link_key_reg, link_device_reg, key);
        end
      end

      always @(posedge clk) begin
        staged_index_reg[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] <=
            staged_index_copy[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH];
      end
    end
  endgenerate

  assign link_hit = incoming_hit_reg[0];

  // ENTRIES
  reg [READ_TRACKERS-1:0] hit_reg;
  reg [READ_TRACKERS-1:0] record_valid_reg;
  reg [READ_TRACKERS*WT_INDEX_WIDTH-1:0] record_index_reg;
  reg [READ_TRACKERS-1:0] query_hit_reg;

  genvar entry;
  generate
    for (entry = 0; entry < READ_TRACKERS; entry = entry + 1) begin : g_entry
      localparam [RT_INDEX_WIDTH-1:0] ENTRY_INDEX = entry;
      localparam integer GROUP = entry / GROUP_ROWS;

      wire [KEY_WIDTH-1:0] entry_key;
      wire [WT_INDEX_WIDTH-1:0] record_index;
      wire allocated_here;
      wire staged_here;
      wire incoming_here;
      wire carried_here;
      wire record_set;

      assign entry_key = {
        id_flat[entry*ID_WIDTH+:ID_WIDTH], line_flat[entry*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]
      };
      assign record_index = record_index_reg[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

      // Record
      // A read in A at the compare is busy by now. A read that was in L and
      // is in A now takes its record with the allocation, so open does not
      // qualify it. Only the first write is kept, because a later write of
      // the line waits for the commit of that one.
      assign allocated_here =
          staged_index_copy[GROUP*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] == ENTRY_INDEX;
      assign staged_here = staged_hit_reg[GROUP] &
          (staged_index_reg[GROUP*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] == ENTRY_INDEX);
      assign incoming_here = incoming_hit_reg[GROUP] & staged_valid_copy[GROUP] & allocated_here;
      assign carried_here = carried_valid_copy[GROUP] & allocated_here;
      assign record_set = ~record_valid_reg[entry] & (carried_here | (take_copy[GROUP] &
          (((hit_reg[entry] | staged_here) & open[entry]) | incoming_here)));

      always @(posedge clk) begin
        if (!rst_n) begin
          hit_reg[entry] <= 1'b0;
          record_valid_reg[entry] <= 1'b0;
          query_hit_reg[entry] <= 1'b0;
        end else begin
          hit_reg[entry] <= open[entry] &
              key_match(entry_key, device[entry], key_copy[GROUP*KEY_WIDTH+:KEY_WIDTH]);
          record_valid_reg[entry] <= record_set | (record_valid_reg[entry] & open[entry]);
          query_hit_reg[entry] <= query_valid_copy[GROUP] & record_valid_reg[entry] &
              (record_index == query_index_copy[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]);
        end
      end

      always @(posedge clk) begin
        if (record_set) begin
          record_index_reg[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] <= carried_here ?
              carried_index_copy[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
              write_index_copy[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        end
      end
    end
  endgenerate

  // HOLD OF A NEW WRITE
  reg hold_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] hold_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= take_reg & ((|hit_reg) | (|staged_hit_reg) | (|incoming_hit_reg));
    end
  end

  always @(posedge clk) begin
    hold_index_reg <= write_index_reg;
  end

  // QUERY ANSWERS
  // A record on its way from the link stage to an entry sits in the link
  // record or in the carried copy, and is checked there.
  reg query_copy_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] query_copy_index_reg;
  reg query_check_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] query_check_index_reg;
  reg query_link_hit_reg;
  reg clear_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] clear_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      query_copy_valid_reg <= 1'b0;
      query_check_valid_reg <= 1'b0;
      query_link_hit_reg <= 1'b0;
      clear_valid_reg <= 1'b0;
    end else begin
      query_copy_valid_reg <= wt_hold_query_valid;
      query_check_valid_reg <= query_copy_valid_reg;
      query_link_hit_reg <= query_copy_valid_reg &
          ((link_record_valid_reg & (link_record_index_reg == query_copy_index_reg)) |
           (carried_valid_copy[0] &
            (carried_index_copy[WT_INDEX_WIDTH-1:0] == query_copy_index_reg)));
      clear_valid_reg <= query_check_valid_reg & ~(|query_hit_reg) & ~query_link_hit_reg;
    end
  end

  always @(posedge clk) begin
    query_copy_index_reg  <= wt_hold_query_index;
    query_check_index_reg <= query_copy_index_reg;
    clear_index_reg       <= query_check_index_reg;
  end

  // OUTPUTS
  assign rt_hold_valid = hold_valid_reg;
  assign rt_hold_index = hold_index_reg;
  assign rt_hold_clear_valid = clear_valid_reg;
  assign rt_hold_clear_index = clear_index_reg;

endmodule
