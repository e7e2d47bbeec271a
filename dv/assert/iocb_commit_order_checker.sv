module iocb_commit_order_checker #(
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    s_wline_id,
    s_wline_tag,
    s_wline_relaxed,
    s_wline_ido,
    wt_retire_valid,
    wt_retire_index,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic wt_alloc_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input logic [ID_WIDTH-1:0] s_wline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input logic s_wline_relaxed;
  input logic s_wline_ido;
  input logic wt_retire_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input logic [WRITE_TRACKERS-1:0] wt_may_commit;
  input logic [WRITE_TRACKERS-1:0] wt_chain_valid;
  input logic [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;

  // SHADOW ENTRIES
  logic [WRITE_TRACKERS-1:0] live;
  logic [WRITE_TRACKERS*ID_WIDTH-1:0] id_flat;
  logic [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;
  logic [WRITE_TRACKERS-1:0] relaxed;
  logic [WRITE_TRACKERS-1:0] ido;
  logic [WRITE_TRACKERS*WRITE_TRACKERS-1:0] older_flat;  // bit j*N+i: i allocated before j

  genvar entry;
  genvar other;
  generate
    for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin : g_shadow
      localparam [WT_INDEX_WIDTH-1:0] INDEX = entry;
      logic alloc_here;
      logic [WRITE_TRACKERS-1:0] older_row;
      logic [WRITE_TRACKERS-1:0] alloc_onehot;

      assign alloc_here = wt_alloc_valid && wt_alloc_index == INDEX;
      assign alloc_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_alloc_valid} << wt_alloc_index;
      assign older_flat[entry*WRITE_TRACKERS+:WRITE_TRACKERS] = older_row;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live[entry] <= 1'b0;
        end else if (alloc_here) begin
          live[entry] <= 1'b1;
        end else if (wt_retire_valid && wt_retire_index == INDEX) begin
          live[entry] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (alloc_here) begin
          id_flat[entry*ID_WIDTH+:ID_WIDTH] <= s_wline_id;
          tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] <= s_wline_tag;
          relaxed[entry] <= s_wline_relaxed;
          ido[entry] <= s_wline_ido;
        end
      end

      // A tracker allocated again is younger than every live write.
      always_ff @(posedge clk) begin
        if (alloc_here) begin
          older_row <= live;
        end else begin
          older_row <= older_row & ~alloc_onehot;
        end
      end
    end
  endgenerate

  // COMMIT ORDER
  // A strict write may commit, or follow a committing write on its chain,
  // only when no older write of its list is still live. A chain from the one
  // blocking write itself is how the younger follows it. A chain is checked
  // when its source retires, because a strict write keeps its successor while
  // older writes of its list are still live and is never committed then.
  generate
    for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin : g_younger
      localparam [WT_INDEX_WIDTH-1:0] YOUNGER = entry;
      logic [WRITE_TRACKERS-1:0] same_list;
      logic [WRITE_TRACKERS-1:0] blockers;
      logic [WRITE_TRACKERS-1:0] chain_sources;
      logic chained_past_blocker;

      for (other = 0; other < WRITE_TRACKERS; other = other + 1) begin : g_other
        if (entry == other) begin : g_self
          assign same_list[other] = 1'b0;
        end else begin : g_pair
          assign same_list[other] =
              id_flat[entry*ID_WIDTH+:ID_WIDTH] == id_flat[other*ID_WIDTH+:ID_WIDTH] &&
              (!ido[entry] ||
               tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] ==
               tag_flat[other*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]);
        end

        assign chain_sources[other] = wt_chain_valid[other] &&
            wt_chain_index_flat[other*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == YOUNGER &&
            wt_retire_valid && wt_retire_index == other;
      end

      assign blockers = {WRITE_TRACKERS{live[entry] && !relaxed[entry]}} & live &
          older_flat[entry*WRITE_TRACKERS+:WRITE_TRACKERS] & same_list;

      // Passes only when the one chain source is the one blocker.
      assign chained_past_blocker = blockers != '0 && chain_sources != '0 &&
          !(blockers == chain_sources && (blockers & (blockers - 1'b1)) == '0);

      commit_in_list_order :
      assert property (@(posedge clk) disable iff (!rst_n) !(blockers != '0 && wt_may_commit[entry]));
      chain_in_list_order :
      assert property (@(posedge clk) disable iff (!rst_n) !chained_past_blocker);
    end
  endgenerate

endmodule

bind iocb_order_table iocb_commit_order_checker #(
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_commit_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .s_wline_id(s_wline_id),
    .s_wline_tag(s_wline_tag),
    .s_wline_relaxed(s_wline_relaxed),
    .s_wline_ido(s_wline_ido),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .wt_may_commit(wt_may_commit),
    .wt_chain_valid(wt_chain_valid),
    .wt_chain_index_flat(wt_chain_index_flat)
);
