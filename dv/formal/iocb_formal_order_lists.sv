// Shape of the ordering table's ID and ID-and-tag lists against the record
// of the commit order checker. Only the formal build reads the entries' own
// ordering bits.
module iocb_order_lists_checker #(
    parameter ID_WIDTH = 2,
    parameter WRITE_TRACKERS = 4,
    parameter LINK_DELAY = 1
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    shadow_live,
    shadow_id_flat,
    shadow_tag_flat,
    shadow_relaxed,
    shadow_ido,
    shadow_older_flat,
    entry_live,
    entry_ido,
    entry_relaxed,
    entry_pred_valid,
    entry_pred_index,
    entry_succ_valid,
    entry_succ_index,
    entry_succ_chainable,
    entry_tail,
    wt_id_flat,
    wt_tag_flat,
    unlink_valid,
    unlink_index,
    unlink_onehot,
    leave_onehot,
    link_write_live,
    link_write_index,
    link_pred_valid,
    link_pred_index
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;

  input wire clk;
  input wire rst_n;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [WRITE_TRACKERS-1:0] shadow_live;
  input wire [WRITE_TRACKERS*ID_WIDTH-1:0] shadow_id_flat;
  input wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] shadow_tag_flat;
  input wire [WRITE_TRACKERS-1:0] shadow_relaxed;
  input wire [WRITE_TRACKERS-1:0] shadow_ido;
  input wire [WRITE_TRACKERS*WRITE_TRACKERS-1:0] shadow_older_flat;  // bit j*N+i: i before j
  input wire [WRITE_TRACKERS-1:0] entry_live;
  input wire [WRITE_TRACKERS-1:0] entry_ido;
  input wire [WRITE_TRACKERS-1:0] entry_relaxed;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  input wire [WRITE_TRACKERS*LISTS*WT_INDEX_WIDTH-1:0] entry_pred_index;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  input wire [WRITE_TRACKERS*LISTS*WT_INDEX_WIDTH-1:0] entry_succ_index;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_chainable;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_tail;
  input wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  input wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  input wire unlink_valid;
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire [WRITE_TRACKERS-1:0] unlink_onehot;
  input wire [WRITE_TRACKERS-1:0] leave_onehot;
  input wire link_write_live;
  input wire [WT_INDEX_WIDTH-1:0] link_write_index;
  input wire [LISTS-1:0] link_pred_valid;
  input wire [LISTS*WT_INDEX_WIDTH-1:0] link_pred_index;

  // LINK WINDOW
  // A write spends LINK_DELAY cycles in the link stage after its wt_alloc.
  reg [LINK_DELAY*WRITE_TRACKERS-1:0] linking_reg;
  reg [WRITE_TRACKERS-1:0] linking;
  wire [WRITE_TRACKERS-1:0] alloc_onehot;
  wire [WRITE_TRACKERS-1:0] tracked;
  wire [WRITE_TRACKERS-1:0] ordered;
  integer stage;

  assign alloc_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_alloc_valid} << wt_alloc_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      linking_reg <= {(LINK_DELAY * WRITE_TRACKERS) {1'b0}};
    end else begin
      linking_reg <= {linking_reg, alloc_onehot};
    end
  end

  always @* begin
    linking = {WRITE_TRACKERS{1'b0}};
    for (stage = 0; stage < LINK_DELAY; stage = stage + 1) begin
      linking = linking | linking_reg[stage*WRITE_TRACKERS+:WRITE_TRACKERS];
    end
  end

  // The rows in the lists, the writes still to be linked and the rows of the
  // two writes retired in the last two cycles. The record orders a write
  // allocated after a retire against nothing retired, so the order checks
  // leave out the row that leaves in this cycle.
  assign tracked = shadow_live | unlink_onehot | leave_onehot;
  assign ordered = shadow_live | unlink_onehot;

  // PENDING UNLINK
  unlink_one_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unlink_onehot & (unlink_onehot - 1'b1)) == {WRITE_TRACKERS{1'b0}});
  unlink_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_valid == |unlink_onehot);
  unlink_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !(unlink_valid && !unlink_onehot[unlink_index]));
  unlink_row_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unlink_onehot & ~(entry_live & ~shadow_live)) == {WRITE_TRACKERS{1'b0}});
  leave_one_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave_onehot & (leave_onehot - 1'b1)) == {WRITE_TRACKERS{1'b0}});
  leave_row_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave_onehot & ~(entry_live & ~shadow_live & ~unlink_onehot)) == {WRITE_TRACKERS{1'b0}});

  // ROWS AGAINST THE RECORD
  rows_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_live & ~tracked) == {WRITE_TRACKERS{1'b0}});
  live_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_live & ~entry_live & ~linking) == {WRITE_TRACKERS{1'b0}});
  linking_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (linking & (entry_live | ~shadow_live)) == {WRITE_TRACKERS{1'b0}});

  genvar row;
  genvar other;
  genvar third;
  genvar list;

  // LINK STAGE
  // The write in the link stage goes behind the youngest row of its list
  // that stays after this cycle, so the hit registers and bypasses must name
  // that row. A write retired in the cycle before is still such a row.
  generate
    for (list = LIST_ID; list <= LIST_TAG; list = list + 1) begin : g_link
      wire [WRITE_TRACKERS-1:0] candidates;
      wire [WT_INDEX_WIDTH-1:0] pred;

      assign pred = link_pred_index[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

      for (row = 0; row < WRITE_TRACKERS; row = row + 1) begin : g_row
        assign candidates[row] = entry_live[row] && !leave_onehot[row] &&
            shadow_id_flat[row*ID_WIDTH+:ID_WIDTH] ==
            shadow_id_flat[link_write_index*ID_WIDTH+:ID_WIDTH] &&
            (list == LIST_ID ||
             shadow_tag_flat[row*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ==
             shadow_tag_flat[link_write_index*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]);
      end

      link_pred_found :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(link_write_live && link_pred_valid[list] != |candidates));
      link_pred_youngest :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(link_write_live && link_pred_valid[list] &&
            !(candidates[pred] &&
              (candidates & ~shadow_older_flat[pred*WRITE_TRACKERS+:WRITE_TRACKERS] &
               ~({{(WRITE_TRACKERS - 1) {1'b0}}, 1'b1} << pred)) == {WRITE_TRACKERS{1'b0}})));
    end
  endgenerate


  generate
    for (row = 0; row < WRITE_TRACKERS; row = row + 1) begin : g_row
      localparam [WT_INDEX_WIDTH-1:0] ROW_INDEX = row;

      fields_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_live[row] &&
            (wt_id_flat[row*ID_WIDTH+:ID_WIDTH] != shadow_id_flat[row*ID_WIDTH+:ID_WIDTH] ||
             wt_tag_flat[row*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] !=
             shadow_tag_flat[row*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ||
             entry_ido[row] != shadow_ido[row] || entry_relaxed[row] != shadow_relaxed[row])));

      // A write about to be linked is younger than every other write.
      linking_youngest :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(linking[row] &&
            ((ordered & ~linking & ~shadow_older_flat[row*WRITE_TRACKERS+:WRITE_TRACKERS]) !=
             {WRITE_TRACKERS{1'b0}})));

      for (other = 0; other < WRITE_TRACKERS; other = other + 1) begin : g_other
        localparam [WT_INDEX_WIDTH-1:0] OTHER_INDEX = other;
        wire both;
        wire other_before;
        wire row_before;
        wire same_id;
        wire same_tag;

        assign both = ordered[row] && ordered[other];
        assign other_before = shadow_older_flat[row*WRITE_TRACKERS+other];
        assign row_before = shadow_older_flat[other*WRITE_TRACKERS+row];
        assign same_id = shadow_id_flat[row*ID_WIDTH+:ID_WIDTH] ==
            shadow_id_flat[other*ID_WIDTH+:ID_WIDTH];
        assign same_tag = same_id &&
            shadow_tag_flat[row*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ==
            shadow_tag_flat[other*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH];

        if (row == other) begin : g_self
          order_irreflexive :
          assert property (@(posedge clk) disable iff (!rst_n) !(ordered[row] && other_before));
        end else begin : g_pair
          order_total :
          assert property (@(posedge clk) disable iff (!rst_n) !(both && other_before == row_before));

          for (third = 0; third < WRITE_TRACKERS; third = third + 1) begin : g_third
            if (third != row && third != other) begin : g_distinct
              order_transitive :
              assert property (@(posedge clk) disable iff (!rst_n)
                  !(both && ordered[third] && other_before &&
                    shadow_older_flat[other*WRITE_TRACKERS+third] &&
                    !shadow_older_flat[row*WRITE_TRACKERS+third]));
            end
          end
        end

        // LISTS
        for (list = LIST_ID; list <= LIST_TAG; list = list + 1) begin : g_list
          localparam ROW_SLOT = row * LISTS + list;
          localparam OTHER_SLOT = other * LISTS + list;
          wire same_key;
          wire linked_pair;
          wire [WT_INDEX_WIDTH-1:0] pred;

          assign same_key = list == LIST_ID ? same_id : same_tag;
          assign linked_pair = row != other && entry_live[row] && entry_live[other] && same_key;
          assign pred = entry_pred_index[ROW_SLOT*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

          if (row != other) begin : g_pair
            one_tail :
            assert property (@(posedge clk) disable iff (!rst_n)
                !(linked_pair && entry_tail[ROW_SLOT] && entry_tail[OTHER_SLOT]));

            // The predecessor is the youngest linked write before this one.
            older_behind_pred :
            assert property (@(posedge clk) disable iff (!rst_n)
                !(linked_pair && other_before &&
                  !(entry_pred_valid[ROW_SLOT] &&
                    (pred == OTHER_INDEX ||
                     shadow_older_flat[pred*WRITE_TRACKERS+other]))));
            younger_behind_succ :
            assert property (@(posedge clk) disable iff (!rst_n)
                !(linked_pair && row_before && !entry_succ_valid[ROW_SLOT]));
          end
        end
      end

      for (list = LIST_ID; list <= LIST_TAG; list = list + 1) begin : g_list
        localparam SLOT = row * LISTS + list;
        wire [WT_INDEX_WIDTH-1:0] pred;
        wire [WT_INDEX_WIDTH-1:0] succ;
        wire pred_same_key;
        wire succ_chainable;

        assign pred = entry_pred_index[SLOT*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        assign succ = entry_succ_index[SLOT*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        assign pred_same_key =
            shadow_id_flat[row*ID_WIDTH+:ID_WIDTH] == shadow_id_flat[pred*ID_WIDTH+:ID_WIDTH] &&
            (list == LIST_ID ||
             shadow_tag_flat[row*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ==
             shadow_tag_flat[pred*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]);
        assign succ_chainable = !shadow_relaxed[succ] &&
            (list == LIST_ID ? !shadow_ido[succ] : shadow_ido[succ]);

        pred_linked :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(entry_live[row] && entry_pred_valid[SLOT] &&
              !(entry_live[pred] && pred_same_key &&
                shadow_older_flat[row*WRITE_TRACKERS+pred] &&
                entry_succ_valid[pred*LISTS+list] &&
                entry_succ_index[(pred*LISTS+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == ROW_INDEX)));
        succ_linked :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(entry_live[row] && entry_succ_valid[SLOT] &&
              !(entry_live[succ] && entry_pred_valid[succ*LISTS+list] &&
                entry_pred_index[(succ*LISTS+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == ROW_INDEX)));
        tail_last :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(entry_live[row] && entry_tail[SLOT] == entry_succ_valid[SLOT]));
        chainable_matches :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(entry_live[row] && entry_succ_valid[SLOT] &&
              entry_succ_chainable[SLOT] != succ_chainable));
      end
    end
  endgenerate

endmodule

// The proof environment's record of live and retired writes is the one the
// checkers keep.
module iocb_order_env_record_checker #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
    rst_n,
    env_live,
    env_allocated,
    env_retired,
    record_live,
    record_linking,
    unlink_onehot
);

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] env_live;
  input wire [WRITE_TRACKERS-1:0] env_allocated;
  input wire [WRITE_TRACKERS-1:0] env_retired;
  input wire [WRITE_TRACKERS-1:0] record_live;
  input wire [WRITE_TRACKERS-1:0] record_linking;
  input wire [WRITE_TRACKERS-1:0] unlink_onehot;

  env_live_matches :
  assert property (@(posedge clk) disable iff (!rst_n) env_live == record_live);
  env_allocated_matches :
  assert property (@(posedge clk) disable iff (!rst_n) env_allocated == record_linking);
  env_retired_matches :
  assert property (@(posedge clk) disable iff (!rst_n) env_retired == unlink_onehot);

endmodule

// Registered eligibility of one write entry against the entry's own state.
module iocb_order_entry_checker #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
    rst_n,
    live_reg,
    ido_reg,
    relaxed_reg,
    pred_valid_reg,
    succ_valid_reg,
    succ_index_reg,
    succ_chainable_reg,
    may_commit_reg,
    chain_valid_reg,
    chain_index_reg,
    unlink_self,
    pred_valid_after
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;

  input wire clk;
  input wire rst_n;
  input wire live_reg;
  input wire ido_reg;
  input wire relaxed_reg;
  input wire [LISTS-1:0] pred_valid_reg;
  input wire [LISTS-1:0] succ_valid_reg;
  input wire [LISTS*WT_INDEX_WIDTH-1:0] succ_index_reg;
  input wire [LISTS-1:0] succ_chainable_reg;
  input wire may_commit_reg;
  input wire chain_valid_reg;
  input wire [WT_INDEX_WIDTH-1:0] chain_index_reg;
  input wire unlink_self;  // the row leaves in this cycle
  input wire [LISTS-1:0] pred_valid_after;  // once the write leaving now has left

  wire [LISTS-1:0] preds;
  wire waits;
  wire id_chain;
  wire tag_chain;
  wire [WT_INDEX_WIDTH-1:0] chain_index;

  assign preds = pred_valid_after;
  assign waits = ido_reg ? preds[LIST_TAG] : preds[LIST_ID];
  assign id_chain = live_reg && succ_valid_reg[LIST_ID] && succ_chainable_reg[LIST_ID] &&
      (!preds[LIST_ID] || (!ido_reg && !relaxed_reg));
  assign tag_chain = live_reg && succ_valid_reg[LIST_TAG] && succ_chainable_reg[LIST_TAG] &&
      (!preds[LIST_TAG] || (ido_reg && !relaxed_reg));
  assign chain_index = id_chain ? succ_index_reg[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
      succ_index_reg[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

  commit_from_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(may_commit_reg && !(live_reg && (relaxed_reg || !waits))));
  chain_from_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_valid_reg == ((id_chain || tag_chain) && !unlink_self));
  chain_index_from_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chain_valid_reg && chain_index_reg != chain_index));

endmodule

// Copies that the table keeps of one register, and the key copies against
// the line registers of the proof top.
module iocb_order_copy_checker #(
    parameter ID_WIDTH = 2,
    parameter WRITE_TRACKERS = 4,
    parameter LINE_ADDR_WIDTH = 42
) (
    clk,
    rst_n,
    unlink_valid,
    unlink_index,
    unlink_group_valid,
    unlink_group_index,
    wline_id,
    wline_tag,
    wline_line,
    wkey_id,
    wkey_tag,
    wkey_line
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire unlink_valid;
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire unlink_group_valid;
  input wire [WT_INDEX_WIDTH-1:0] unlink_group_index;
  input wire [ID_WIDTH-1:0] wline_id;
  input wire [IOCB_TAG_WIDTH-1:0] wline_tag;
  input wire [LINE_ADDR_WIDTH-1:0] wline_line;
  input wire [ID_WIDTH-1:0] wkey_id;
  input wire [IOCB_TAG_WIDTH-1:0] wkey_tag;
  input wire [LINE_ADDR_WIDTH-1:0] wkey_line;

  unlink_copy_valid :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_group_valid == unlink_valid);
  unlink_copy_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(unlink_valid && unlink_group_index != unlink_index));
  wkey_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wkey_id == wline_id && wkey_tag == wline_tag && wkey_line == wline_line);

endmodule

// The leave registers hold the state of the row that leaves in this cycle,
// and every copy of them and of the link bypass holds the same.
module iocb_order_leave_checker #(
    parameter WRITE_TRACKERS = 4,
    parameter COPIES = 2
) (
    clk,
    rst_n,
    leave_onehot,
    copy_valid,
    copy_index_flat,
    copy_pred_valid_flat,
    copy_pred_index_flat,
    copy_succ_valid_flat,
    copy_succ_index_flat,
    copy_succ_chainable_flat,
    copy_tail_flat,
    bypass_flat,
    previous_index_flat,
    entry_pred_valid,
    entry_pred_index,
    entry_succ_valid,
    entry_succ_index,
    entry_succ_chainable,
    entry_tail
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] leave_onehot;
  input wire [COPIES-1:0] copy_valid;
  input wire [COPIES*WT_INDEX_WIDTH-1:0] copy_index_flat;
  input wire [COPIES*LISTS-1:0] copy_pred_valid_flat;
  input wire [COPIES*LIST_INDEX_WIDTH-1:0] copy_pred_index_flat;
  input wire [COPIES*LISTS-1:0] copy_succ_valid_flat;
  input wire [COPIES*LIST_INDEX_WIDTH-1:0] copy_succ_index_flat;
  input wire [COPIES*LISTS-1:0] copy_succ_chainable_flat;
  input wire [COPIES*LISTS-1:0] copy_tail_flat;
  input wire [COPIES*LISTS-1:0] bypass_flat;
  input wire [COPIES*WT_INDEX_WIDTH-1:0] previous_index_flat;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  input wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_pred_index;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  input wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_succ_index;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_chainable;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_tail;

  wire [WT_INDEX_WIDTH-1:0] index;

  assign index = copy_index_flat[WT_INDEX_WIDTH-1:0];

  leave_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_onehot == ({{(WRITE_TRACKERS - 1) {1'b0}}, copy_valid[0]} << index));

  genvar copy;
  genvar list;

  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      link_copy_agrees :
      assert property (@(posedge clk) disable iff (!rst_n)
          bypass_flat[copy*LISTS+:LISTS] == bypass_flat[LISTS-1:0] &&
          previous_index_flat[copy*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] ==
          previous_index_flat[WT_INDEX_WIDTH-1:0]);
      leave_copy_agrees :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy_valid[copy] == copy_valid[0] &&
          !(copy_valid[0] &&
            (copy_index_flat[copy*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] != index ||
             copy_pred_valid_flat[copy*LISTS+:LISTS] != copy_pred_valid_flat[LISTS-1:0] ||
             copy_pred_index_flat[copy*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH] !=
             copy_pred_index_flat[LIST_INDEX_WIDTH-1:0] ||
             copy_succ_valid_flat[copy*LISTS+:LISTS] != copy_succ_valid_flat[LISTS-1:0] ||
             copy_succ_index_flat[copy*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH] !=
             copy_succ_index_flat[LIST_INDEX_WIDTH-1:0] ||
             copy_succ_chainable_flat[copy*LISTS+:LISTS] != copy_succ_chainable_flat[LISTS-1:0] ||
             copy_tail_flat[copy*LISTS+:LISTS] != copy_tail_flat[LISTS-1:0])));
    end

    for (list = 0; list < LISTS; list = list + 1) begin : g_list
      localparam SLOT = list;
      wire [WT_INDEX_WIDTH-1:0] row_pred;
      wire [WT_INDEX_WIDTH-1:0] row_succ;

      assign row_pred = entry_pred_index[(index*LISTS+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
      assign row_succ = entry_succ_index[(index*LISTS+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

      leave_pred_of_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(copy_valid[0] &&
            (copy_pred_valid_flat[SLOT] != entry_pred_valid[index*LISTS+list] ||
             (entry_pred_valid[index*LISTS+list] &&
              copy_pred_index_flat[SLOT*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] != row_pred))));
      leave_succ_of_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(copy_valid[0] &&
            (copy_succ_valid_flat[SLOT] != entry_succ_valid[index*LISTS+list] ||
             copy_tail_flat[SLOT] != entry_tail[index*LISTS+list] ||
             (entry_succ_valid[index*LISTS+list] &&
              (copy_succ_index_flat[SLOT*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] != row_succ ||
               copy_succ_chainable_flat[SLOT] != entry_succ_chainable[index*LISTS+list])))));
    end
  endgenerate

endmodule
