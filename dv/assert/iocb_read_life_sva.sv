module iocb_read_life_sva #(
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    rt_alloc_valid,
    rt_alloc_index,
    rt_release_valid,
    rt_release_index,
    rt_ready,
    m_rreq_valid,
    m_rreq_index,
    finish,
    available,
    head_valid,
    head_index
);

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic rt_release_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_release_index;
  input logic [READ_TRACKERS-1:0] rt_ready;
  input logic m_rreq_valid;
  input logic [RT_INDEX_WIDTH-1:0] m_rreq_index;
  input logic [READ_TRACKERS-1:0] finish;
  input logic [READ_TRACKERS-1:0] available;  // free list, not yet at its head
  input logic head_valid;
  input logic [RT_INDEX_WIDTH-1:0] head_index;

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic in_use;  // allocated and not yet freed
      logic released;  // released by the reorder unit since its allocation
      logic alloc_here;
      logic release_here;
      logic at_head;

      assign alloc_here = rt_alloc_valid && rt_alloc_index == INDEX;
      assign release_here = rt_release_valid && rt_release_index == INDEX;
      assign at_head = head_valid && head_index == INDEX;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_use <= 1'b0;
          released <= 1'b0;
        end else begin
          in_use <= alloc_here || (in_use && !finish[tracker]);
          released <= release_here || (released && !alloc_here);
        end
      end

      // READ TRACKER LIFE
      read_allocated_when_unused :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_here |-> !in_use);
      read_released_once :
      assert property (@(posedge clk) disable iff (!rst_n) release_here |-> in_use && !released);
      read_freed_after_release :
      assert property (@(posedge clk) disable iff (!rst_n)
          finish[tracker] |-> in_use && (released || release_here));
      read_ready_while_used :
      assert property (@(posedge clk) disable iff (!rst_n) rt_ready[tracker] |-> in_use);
      read_request_while_used :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rreq_valid && m_rreq_index == INDEX |-> in_use);
      read_in_one_place :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot({available[tracker], at_head, in_use}));
    end
  endgenerate

endmodule

bind iocb_read_tracker iocb_read_life_sva #(
    .READ_TRACKERS(READ_TRACKERS)
) u_read_life_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_index(rt_alloc_index),
    .rt_release_valid(rt_release_valid),
    .rt_release_index(rt_release_index),
    .rt_ready(rt_ready),
    .m_rreq_valid(m_rreq_valid),
    .m_rreq_index(m_rreq_index),
    .finish(finish),
    .available(u_free_list.available_reg),
    .head_valid(u_free_list.head_valid_reg),
    .head_index(u_free_list.head_index_reg)
);
