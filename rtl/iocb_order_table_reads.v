// Read side of the ordering table: read link stage, read allocation and read pointers.
module iocb_order_table_reads #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    read_take,
    s_rline_id,
    s_rline_tag,
    s_rline_relaxed,
    s_rline_ido,
    s_rline_nosnoop,
    s_rline_opcode,
    s_rline_rtype,
    s_rline_line,
    s_rline_mask,
    s_rline_rbidx,
    rt_free_valid,
    rt_free_index,
    pair_wait,
    pair_line,
    bypass_wait,
    bypass_line,
    link_write_atomic,
    link_write_index,
    link_write_id,
    link_write_tag,
    link_write_line,
    link_write_opcode,
    link_write_rtype,
    link_write_nosnoop,
    link_write_rbidx,
    previous_write_index,
    table_wait_valid,
    table_wait_index,
    table_line_valid,
    table_line_index,
    table_wait_answer,
    table_wait_answer_leaving,
    table_line_answer,
    table_line_answer_leaving,
    unlink_valid,
    unlink_index,
    leave_pred_valid_next,
    leave_pred_index_next,
    leave_valid,
    leave_index,
    leave_pred_valid,
    leave_pred_index,
    read_link_valid,
    read_link_device,
    read_link_load,
    atomic_alloc,
    read_link_leave,
    rt_link_valid,
    rt_link_line,
    rt_link_may_issue,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_mask,
    rt_alloc_rbidx,
    rt_alloc_wt_index,
    rt_alloc_id,
    rt_alloc_tag,
    rt_alloc_may_issue,
    rt_alloc_order_point,
    rt_may_issue,
    rt_order_point,
    rt_id_flat,
    rt_tag_flat
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;
  localparam LIST_LINE = 2;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;
  localparam GROUP_ROWS = 16;
  localparam READ_GROUPS = (READ_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;

  input wire clk;
  input wire rst_n;
  input wire read_take;
  input wire [ID_WIDTH-1:0] s_rline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input wire s_rline_relaxed;
  input wire s_rline_ido;
  input wire s_rline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input wire [IOCB_LINE_BYTES-1:0] s_rline_mask;
  input wire [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  input wire pair_wait;  // the write taken with the read, registered compares
  input wire pair_line;
  input wire bypass_wait;
  input wire bypass_line;
  input wire link_write_atomic;
  input wire [WT_INDEX_WIDTH-1:0] link_write_index;
  input wire [ID_WIDTH-1:0] link_write_id;
  input wire [IOCB_TAG_WIDTH-1:0] link_write_tag;
  input wire [LINE_ADDR_WIDTH-1:0] link_write_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] link_write_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] link_write_rtype;
  input wire link_write_nosnoop;
  input wire [R_INDEX_WIDTH-1:0] link_write_rbidx;
  input wire [WT_INDEX_WIDTH-1:0] previous_write_index;  // linked at the end of the transfer
  input wire table_wait_valid;
  input wire [WT_INDEX_WIDTH-1:0] table_wait_index;
  input wire table_line_valid;
  input wire [WT_INDEX_WIDTH-1:0] table_line_index;
  input wire table_wait_answer;  // reduced in T for the read of the next cycle
  input wire table_wait_answer_leaving;
  input wire table_line_answer;
  input wire table_line_answer_leaving;
  input wire unlink_valid;  // retire of the previous cycle
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire [LISTS-1:0] leave_pred_valid_next;
  input wire [LIST_INDEX_WIDTH-1:0] leave_pred_index_next;
  input wire leave_valid;  // the write leaving in this cycle
  input wire [WT_INDEX_WIDTH-1:0] leave_index;
  input wire [LISTS-1:0] leave_pred_valid;
  input wire [LIST_INDEX_WIDTH-1:0] leave_pred_index;
  output wire read_link_valid;
  output wire read_link_device;
  output wire read_link_load;  // the read link registers take the offered read
  output wire atomic_alloc;
  output wire read_link_leave;
  output wire rt_link_valid;  // the read in the link stage, for the write probe
  output wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  output wire rt_link_may_issue;
  output wire rt_alloc_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  output wire rt_alloc_nosnoop;
  output wire rt_alloc_relaxed;
  output wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  output wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  output wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  output wire [ID_WIDTH-1:0] rt_alloc_id;
  output wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;
  output wire rt_alloc_may_issue;
  output wire rt_alloc_order_point;
  output wire [READ_TRACKERS-1:0] rt_may_issue;
  output wire [READ_TRACKERS-1:0] rt_order_point;
  output wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  output wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;

  // READ LINK STAGE
  reg read_link_valid_reg;
  reg read_link_first_reg;  // compare results still to be collected
  reg [ID_WIDTH-1:0] read_link_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] read_link_tag_reg;
  reg read_link_relaxed_reg;
  reg read_link_ido_reg;
  reg read_link_nosnoop_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] read_link_opcode_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] read_link_rtype_reg;
  reg [LINE_ADDR_WIDTH-1:0] read_link_line_reg;
  reg [IOCB_LINE_BYTES-1:0] read_link_mask_reg;
  reg [R_INDEX_WIDTH-1:0] read_link_rbidx_reg;
  reg held_wait_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] held_wait_index_reg;
  reg held_line_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] held_line_index_reg;

  // FIRST ANSWER
  // The write taken with the read is the youngest candidate, then the write
  // linked at the end of the transfer cycle, then the table.
  wire new_wait;
  wire new_line;
  wire found_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] found_wait_index;
  wire found_line_valid;
  wire [WT_INDEX_WIDTH-1:0] found_line_index;

  assign new_wait = pair_wait;
  assign new_line = pair_line;

  assign found_wait_valid = !read_link_first_reg ? held_wait_valid_reg :
      new_wait || bypass_wait || table_wait_valid;
  assign found_wait_index = !read_link_first_reg ? held_wait_index_reg :
      new_wait ? link_write_index : bypass_wait ? previous_write_index : table_wait_index;
  assign found_line_valid = !read_link_first_reg ? held_line_valid_reg :
      new_line || bypass_line || table_line_valid;
  assign found_line_index = !read_link_first_reg ? held_line_index_reg :
      new_line ? link_write_index : bypass_line ? previous_write_index : table_line_index;

  // STEP PAST THE LEAVING WRITE
  wire wait_step;
  wire line_step;
  wire leave_wait_pred_valid;
  wire stepped_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] stepped_wait_index;
  wire stepped_line_valid;
  wire [WT_INDEX_WIDTH-1:0] stepped_line_index;

  assign leave_wait_pred_valid = read_link_ido_reg ? leave_pred_valid[LIST_TAG] :
      leave_pred_valid[LIST_ID];
  assign wait_step = found_wait_valid && leave_valid && found_wait_index == leave_index;
  assign line_step = found_line_valid && leave_valid && found_line_index == leave_index;
  assign stepped_wait_valid = wait_step ? leave_wait_pred_valid : found_wait_valid;
  assign stepped_wait_index = wait_step ?
      (read_link_ido_reg ?
          leave_pred_index[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          leave_pred_index[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) :
      found_wait_index;
  assign stepped_line_valid = line_step ? leave_pred_valid[LIST_LINE] : found_line_valid;
  assign stepped_line_index = line_step ?
      leave_pred_index[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] : found_line_index;

  // REGISTERED ANSWER BITS
  // rt_alloc_may_issue and rt_alloc_order_point feed the read tracker's
  // request register in this cycle, so they are built from these registers
  // and not from the reduced table answer.
  reg answer_wait_reg;
  reg answer_wait_leaving_reg;
  reg answer_line_reg;
  reg answer_line_leaving_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_wait_reg <= 1'b0;
      answer_wait_leaving_reg <= 1'b0;
      answer_line_reg <= 1'b0;
      answer_line_leaving_reg <= 1'b0;
    end else begin
      answer_wait_reg <= table_wait_answer;
      answer_wait_leaving_reg <= table_wait_answer_leaving;
      answer_line_reg <= table_line_answer;
      answer_line_leaving_reg <= table_line_answer_leaving;
    end
  end

  wire held_wait_clear;
  wire held_line_clear;
  wire first_wait_clear;
  wire first_line_clear;
  wire wait_clear;
  wire line_clear;

  assign held_wait_clear = !held_wait_valid_reg || (leave_valid &&
      held_wait_index_reg == leave_index && !leave_wait_pred_valid);
  assign held_line_clear = !held_line_valid_reg || (leave_valid &&
      held_line_index_reg == leave_index && !leave_pred_valid[LIST_LINE]);
  assign first_wait_clear = !new_wait && !bypass_wait &&
      (!answer_wait_reg || (answer_wait_leaving_reg && !leave_wait_pred_valid));
  assign first_line_clear = !new_line && !bypass_line &&
      (!answer_line_reg || (answer_line_leaving_reg && !leave_pred_valid[LIST_LINE]));
  assign wait_clear = read_link_first_reg ? first_wait_clear : held_wait_clear;
  assign line_clear = read_link_first_reg ? first_line_clear : held_line_clear;

  // READ ALLOCATION
  // An atomic in the write link stage takes the read free-list head, and a
  // read in the read link stage then waits for one cycle.
  assign atomic_alloc = link_write_atomic;
  assign read_link_leave = read_link_valid_reg && rt_free_valid && !link_write_atomic;

  assign rt_alloc_valid = read_link_leave || atomic_alloc;
  assign rt_alloc_index = rt_free_index;
  assign rt_alloc_line = atomic_alloc ? link_write_line : read_link_line_reg;
  assign rt_alloc_opcode = atomic_alloc ? link_write_opcode : read_link_opcode_reg;
  assign rt_alloc_rtype = atomic_alloc ? link_write_rtype : read_link_rtype_reg;
  assign rt_alloc_nosnoop = atomic_alloc ? link_write_nosnoop : read_link_nosnoop_reg;
  assign rt_alloc_relaxed = atomic_alloc || read_link_relaxed_reg;
  assign rt_alloc_mask = atomic_alloc ? {IOCB_LINE_BYTES{1'b0}} : read_link_mask_reg;
  assign rt_alloc_rbidx = atomic_alloc ? link_write_rbidx : read_link_rbidx_reg;
  assign rt_alloc_wt_index = link_write_index;
  assign rt_alloc_id = atomic_alloc ? link_write_id : read_link_id_reg;
  assign rt_alloc_tag = atomic_alloc ? link_write_tag : read_link_tag_reg;
  assign rt_alloc_may_issue = atomic_alloc || line_clear;
  assign rt_alloc_order_point = atomic_alloc || read_link_relaxed_reg || wait_clear;

  // A read that cannot allocate stays in the link stage and keeps stepping
  // its pointers past every write that leaves meanwhile.
  wire read_link_stay;

  assign read_link_stay = read_link_valid_reg && !read_link_leave;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_link_valid_reg <= 1'b0;
      read_link_first_reg <= 1'b0;
      held_wait_valid_reg <= 1'b0;
      held_line_valid_reg <= 1'b0;
    end else if (read_link_stay) begin
      read_link_first_reg <= 1'b0;
      held_wait_valid_reg <= stepped_wait_valid;
      held_line_valid_reg <= stepped_line_valid;
    end else begin
      read_link_valid_reg <= read_take;
      read_link_first_reg <= read_take;
    end
  end

  always @(posedge clk) begin
    if (read_link_stay) begin
      held_wait_index_reg <= stepped_wait_index;
      held_line_index_reg <= stepped_line_index;
    end else begin
      read_link_id_reg <= s_rline_id;
      read_link_tag_reg <= s_rline_tag;
      read_link_relaxed_reg <= s_rline_relaxed;
      read_link_ido_reg <= s_rline_ido;
      read_link_nosnoop_reg <= s_rline_nosnoop;
      read_link_opcode_reg <= s_rline_opcode;
      read_link_rtype_reg <= s_rline_rtype;
      read_link_line_reg <= s_rline_line;
      read_link_mask_reg <= s_rline_mask;
      read_link_rbidx_reg <= s_rline_rbidx;
    end
  end

  assign read_link_valid = read_link_valid_reg;
  assign read_link_device = read_link_rtype_reg == IOCB_RTYPE_DEVICE;
  assign read_link_load = !read_link_stay;
  assign rt_link_valid = read_link_valid_reg;
  assign rt_link_line = read_link_line_reg;
  assign rt_link_may_issue = line_clear;

  // GROUP COPIES
  // The allocation reaches the read entries one cycle later from a copy per
  // group of rows, so no decision of the link stage fans out to every entry.
  // The free-list head copy also serves as the allocated index. The leaving
  // write comes from copies of its own, loaded in the cycle before it leaves.
  localparam ALLOC_WIDTH = ID_WIDTH + IOCB_TAG_WIDTH + 4 + 2 * WT_INDEX_WIDTH;
  localparam LEAVE_WIDTH = WT_INDEX_WIDTH + LISTS + LIST_INDEX_WIDTH;

  wire [READ_GROUPS-1:0] alloc_valid_reg;
  wire [READ_GROUPS-1:0] free_valid_reg;
  wire [READ_GROUPS-1:0] leave_valid_reg;
  wire [READ_GROUPS*RT_INDEX_WIDTH-1:0] free_index_reg;
  wire [READ_GROUPS*ID_WIDTH-1:0] alloc_id_reg;
  wire [READ_GROUPS*IOCB_TAG_WIDTH-1:0] alloc_tag_reg;
  wire [READ_GROUPS-1:0] alloc_relaxed_reg;
  wire [READ_GROUPS-1:0] alloc_ido_reg;
  wire [READ_GROUPS-1:0] alloc_wait_valid_reg;
  wire [READ_GROUPS*WT_INDEX_WIDTH-1:0] alloc_wait_index_reg;
  wire [READ_GROUPS-1:0] alloc_line_valid_reg;
  wire [READ_GROUPS*WT_INDEX_WIDTH-1:0] alloc_line_index_reg;
  wire [READ_GROUPS*WT_INDEX_WIDTH-1:0] leave_index_reg;
  wire [READ_GROUPS*LISTS-1:0] leave_pred_valid_reg;
  wire [READ_GROUPS*LIST_INDEX_WIDTH-1:0] leave_pred_index_reg;
  wire [ALLOC_WIDTH-1:0] alloc_fields;

  assign alloc_fields = {
    rt_alloc_id,
    rt_alloc_tag,
    rt_alloc_relaxed,
    !atomic_alloc && read_link_ido_reg,
    !atomic_alloc && stepped_wait_valid,
    stepped_wait_index,
    !atomic_alloc && stepped_line_valid,
    stepped_line_index
  };

  genvar group;

  generate
    for (group = 0; group < READ_GROUPS; group = group + 1) begin : g_read_group
      iocb_copy_reg #(
          .WIDTH(3),
          .RESET(1)
      ) u_valid_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({rt_alloc_valid, rt_free_valid, unlink_valid}),
          .q({alloc_valid_reg[group], free_valid_reg[group], leave_valid_reg[group]})
      );

      iocb_copy_reg #(
          .WIDTH(RT_INDEX_WIDTH)
      ) u_free_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(rt_free_index),
          .q(free_index_reg[group*RT_INDEX_WIDTH+:RT_INDEX_WIDTH])
      );

      iocb_copy_reg #(
          .WIDTH(ALLOC_WIDTH)
      ) u_alloc_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(alloc_fields),
          .q({
            alloc_id_reg[group*ID_WIDTH+:ID_WIDTH],
            alloc_tag_reg[group*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH],
            alloc_relaxed_reg[group],
            alloc_ido_reg[group],
            alloc_wait_valid_reg[group],
            alloc_wait_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH],
            alloc_line_valid_reg[group],
            alloc_line_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]
          })
      );

      iocb_copy_reg #(
          .WIDTH(LEAVE_WIDTH)
      ) u_leave_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({unlink_index, leave_pred_valid_next, leave_pred_index_next}),
          .q({
            leave_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH],
            leave_pred_valid_reg[group*LISTS+:LISTS],
            leave_pred_index_reg[group*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]
          })
      );
    end
  endgenerate

  // READ ENTRIES
  genvar entry;

  generate
    for (entry = 0; entry < READ_TRACKERS; entry = entry + 1) begin : g_read_entry
      localparam GROUP = entry / GROUP_ROWS;
      localparam [RT_INDEX_WIDTH-1:0] ROW_INDEX = entry;
      wire allocating;
      wire freeing;

      assign freeing = free_index_reg[GROUP*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] == ROW_INDEX;
      assign allocating = alloc_valid_reg[GROUP] && freeing;

      iocb_order_table_read_entry #(
          .ID_WIDTH(ID_WIDTH),
          .WRITE_TRACKERS(WRITE_TRACKERS)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .free_valid(free_valid_reg[GROUP]),
          .free_select(freeing),
          .alloc_valid(allocating),
          .alloc_id(alloc_id_reg[GROUP*ID_WIDTH+:ID_WIDTH]),
          .alloc_tag(alloc_tag_reg[GROUP*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .alloc_relaxed(alloc_relaxed_reg[GROUP]),
          .alloc_ido(alloc_ido_reg[GROUP]),
          .alloc_wait_valid(alloc_wait_valid_reg[GROUP]),
          .alloc_wait_index(alloc_wait_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .alloc_line_valid(alloc_line_valid_reg[GROUP]),
          .alloc_line_index(alloc_line_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .unlink_valid(leave_valid_reg[GROUP]),
          .unlink_index(leave_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .unlink_pred_valid(leave_pred_valid_reg[GROUP*LISTS+:LISTS]),
          .unlink_pred_index(leave_pred_index_reg[GROUP*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .id(rt_id_flat[entry*ID_WIDTH+:ID_WIDTH]),
          .tag(rt_tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .may_issue(rt_may_issue[entry]),
          .order_point(rt_order_point[entry])
      );
    end
  endgenerate

endmodule
