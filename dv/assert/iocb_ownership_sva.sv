module iocb_ownership_sva #(
    parameter WRITE_TRACKERS = 128,
    parameter LINE_ADDR_WIDTH = 42
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    wt_line_flat,
    granted,
    finish,
    commit_onehot,
    retire_valid,
    retire_index,
    bdone_valid,
    write_back_sent,
    write_back_index,
    reserved_sent,
    grant_valid,
    grant_index,
    grant_data_valid,
    grant_data_index,
    release_valid,
    release_index,
    hold_valid,
    hold_index,
    available,
    head_valid,
    head_index
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic wt_alloc_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input logic [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input logic [WRITE_TRACKERS-1:0] granted;
  input logic [WRITE_TRACKERS-1:0] finish;
  input logic [WRITE_TRACKERS-1:0] commit_onehot;
  input logic retire_valid;
  input logic [WT_INDEX_WIDTH-1:0] retire_index;
  input logic bdone_valid;
  input logic write_back_sent;
  input logic [WT_INDEX_WIDTH-1:0] write_back_index;
  input logic reserved_sent;
  input logic grant_valid;
  input logic [WT_INDEX_WIDTH-1:0] grant_index;
  input logic grant_data_valid;
  input logic [WT_INDEX_WIDTH-1:0] grant_data_index;
  input logic release_valid;
  input logic [WT_INDEX_WIDTH-1:0] release_index;
  input logic hold_valid;
  input logic [WT_INDEX_WIDTH-1:0] hold_index;
  input logic [WRITE_TRACKERS-1:0] available;
  input logic head_valid;
  input logic [WT_INDEX_WIDTH-1:0] head_index;

  logic [WRITE_TRACKERS-1:0] believes;

  // B CONTRIBUTION
  bdone_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && retire_valid) |-> bdone_valid);
  bdone_only_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) bdone_valid |-> $past(retire_valid));

  genvar tracker;
  genvar other;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic live;
      logic in_use;
      logic write_back_owed;
      logic owned;
      logic hold_owed;
      logic alloc_here;
      logic retire_here;
      logic write_back_here;
      logic grant_here;
      logic release_here;
      logic hold_here;
      logic at_head;

      assign alloc_here = wt_alloc_valid && wt_alloc_index == INDEX;
      assign retire_here = retire_valid && retire_index == INDEX;
      assign write_back_here = write_back_sent && write_back_index == INDEX;
      assign grant_here = (grant_valid && grant_index == INDEX) ||
          (grant_data_valid && grant_data_index == INDEX);
      assign release_here = release_valid && release_index == INDEX;
      assign hold_here = hold_valid && hold_index == INDEX;
      assign at_head = head_valid && head_index == INDEX;
      assign believes[tracker] = granted[tracker] || write_back_owed;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live <= 1'b0;
          in_use <= 1'b0;
          write_back_owed <= 1'b0;
          owned <= 1'b0;
          hold_owed <= 1'b0;
        end else begin
          live <= alloc_here || (live && !retire_here);
          in_use <= alloc_here || (in_use && !finish[tracker]);
          write_back_owed <= commit_onehot[tracker] || (write_back_owed && !write_back_here);
          owned <= grant_here || (owned && !write_back_here && !release_here);
          hold_owed <= hold_here || (hold_owed && !(write_back_here && reserved_sent));
        end
      end

      // EXCLUSIVE OWNERSHIP
      granted_after_grant :
      assert property (@(posedge clk) disable iff (!rst_n) believes[tracker] |-> owned);
      write_back_of_owned_line :
      assert property (@(posedge clk) disable iff (!rst_n) write_back_here |-> owned && write_back_owed);
      released_while_granted :
      assert property (@(posedge clk) disable iff (!rst_n) release_here |-> granted[tracker]);
      reserved_write_back_after_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_back_here && reserved_sent |-> hold_owed);

      // RETIRE ONCE
      retired_while_live :
      assert property (@(posedge clk) disable iff (!rst_n) retire_here |-> live);
      freed_after_retire_only :
      assert property (@(posedge clk) disable iff (!rst_n) finish[tracker] |-> in_use && !live);
      allocated_when_unused :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_here |-> !in_use);
      in_exactly_one_place :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot({available[tracker], at_head, in_use}));
    end

    // ONE OWNER PER LINE
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_first
      for (other = tracker + 1; other < WRITE_TRACKERS; other = other + 1) begin : g_second
        lines_differ_when_both_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            believes[tracker] && believes[other] |->
            wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] !=
            wt_line_flat[other*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]);
      end
    end
  endgenerate

endmodule

bind iocb_write_tracker iocb_ownership_sva #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH)
) u_ownership_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_line_flat(wt_line_flat),
    .granted(granted),
    .finish(finish),
    .commit_onehot(commit_onehot),
    .retire_valid(retire_valid),
    .retire_index(retire_index),
    .bdone_valid(wt_bdone_valid),
    .write_back_sent(write_back_sent),
    .write_back_index(m_wb_index),
    .reserved_sent(m_wb_reserved),
    .grant_valid(s_wrsp_valid && s_wrsp_opcode == IOCB_RSP_GRANT),
    .grant_index(s_wrsp_index),
    .grant_data_valid(s_wdat_valid),
    .grant_data_index(s_wdat_index),
    .release_valid(snp_release_valid),
    .release_index(snp_release_index),
    .hold_valid(snp_hold_valid),
    .hold_index(snp_hold_index),
    .available(u_free_list.available_reg),
    .head_valid(u_free_list.head_valid_reg),
    .head_index(u_free_list.head_index_reg)
);
