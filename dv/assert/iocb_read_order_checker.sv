module iocb_read_order_checker #(
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    s_wline_id,
    s_wline_tag,
    s_wline_stamp,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_ido,
    s_rline_stamp,
    s_read_frontier,
    wt_alloc_valid,
    wt_alloc_index,
    wt_retire_valid,
    wt_retire_index,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_relaxed,
    rt_alloc_order_point,
    rt_order_point
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic [ID_WIDTH-1:0] s_wline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input logic [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input logic s_rline_valid;
  input logic s_rline_ready;
  input logic [ID_WIDTH-1:0] s_rline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input logic s_rline_ido;
  input logic [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input logic [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  input logic wt_alloc_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input logic wt_retire_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input logic rt_free_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_free_index;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic rt_alloc_relaxed;
  input logic rt_alloc_order_point;
  input logic [READ_TRACKERS-1:0] rt_order_point;

  function automatic logic stamp_older(input logic [IOCB_STAMP_WIDTH-1:0] first,
                                       input logic [IOCB_STAMP_WIDTH-1:0] second);
    logic [IOCB_STAMP_WIDTH-1:0] distance;
    distance = second - first;
    return distance != '0 && !distance[IOCB_STAMP_WIDTH-1];
  endfunction

  logic read_take;

  assign read_take = s_rline_valid && s_rline_ready;

  // WRITE RECORD
  // A stamp that the frontier has passed is older than every read to come,
  // however far the stamps wrap afterwards.
  logic [WRITE_TRACKERS-1:0] live;
  logic [WRITE_TRACKERS-1:0] aged;
  logic [WRITE_TRACKERS*ID_WIDTH-1:0] id_flat;
  logic [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;
  logic [WRITE_TRACKERS*IOCB_STAMP_WIDTH-1:0] stamp_flat;
  logic [WRITE_TRACKERS-1:0] read_waits_on;  // the read at the port waits on it
  logic [WRITE_TRACKERS-1:0] retire_onehot;
  logic [WRITE_TRACKERS-1:0] alloc_onehot;
  assign alloc_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_alloc_valid} << wt_alloc_index;
  assign retire_onehot = {{(WRITE_TRACKERS - 1) {1'b0}}, wt_retire_valid} << wt_retire_index;

  genvar write;
  generate
    for (write = 0; write < WRITE_TRACKERS; write = write + 1) begin : g_write
      localparam [WT_INDEX_WIDTH-1:0] INDEX = write;
      logic alloc_here;
      logic [ID_WIDTH-1:0] id;
      logic [IOCB_TAG_WIDTH-1:0] tag;
      logic [IOCB_STAMP_WIDTH-1:0] stamp;
      logic on_read_list;
      logic new_on_read_list;

      assign alloc_here = wt_alloc_valid && wt_alloc_index == INDEX;
      assign id = id_flat[write*ID_WIDTH+:ID_WIDTH];
      assign tag = tag_flat[write*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH];
      assign stamp = stamp_flat[write*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
      assign on_read_list = id == s_rline_id && (!s_rline_ido || tag == s_rline_tag);
      assign new_on_read_list = s_wline_id == s_rline_id &&
          (!s_rline_ido || s_wline_tag == s_rline_tag);

      // A write allocated in the cycle of the read counts when its AW came
      // first, which its stamp tells.
      assign read_waits_on[write] = alloc_here ?
          new_on_read_list && stamp_older(s_wline_stamp, s_rline_stamp) :
          live[write] && on_read_list && (aged[write] || stamp_older(stamp, s_rline_stamp));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live[write] <= 1'b0;
          aged[write] <= 1'b0;
        end else if (alloc_here) begin
          live[write] <= 1'b1;
          aged[write] <= stamp_older(s_wline_stamp, s_read_frontier);
        end else begin
          live[write] <= live[write] && !retire_onehot[write];
          aged[write] <= aged[write] || stamp_older(stamp, s_read_frontier);
        end
      end

      always_ff @(posedge clk) begin
        if (alloc_here) begin
          id_flat[write*ID_WIDTH+:ID_WIDTH] <= s_wline_id;
          tag_flat[write*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] <= s_wline_tag;
          stamp_flat[write*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] <= s_wline_stamp;
        end
      end
    end
  endgenerate

  // READ IN THE LINK STAGE
  // Reads reach rt_alloc in the order of their transfer, and an atomic's
  // allocation is relaxed. A write tracker allocated again leaves every set
  // of writes that a read waits on.
  logic [WRITE_TRACKERS-1:0] link_waits_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_waits_on <= '0;
    end else if (read_take) begin
      link_waits_on <= read_waits_on;
    end else begin
      link_waits_on <= link_waits_on & ~alloc_onehot;
    end
  end

  // ALLOCATION BITS
  // The read entry shows a read from the second cycle after its rt_alloc,
  // and the read tracker keeps rt_alloc_order_point until then. A retire
  // shows in rt_alloc one cycle later than in the record, and on the entries
  // two cycles later, even when the write tracker is allocated again in the
  // second cycle.
  logic alloc_last_valid;
  logic [RT_INDEX_WIDTH-1:0] alloc_last_index;
  logic alloc_last_point;
  logic [WRITE_TRACKERS-1:0] retired_last;
  logic [WRITE_TRACKERS-1:0] retired_before_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_last_valid <= 1'b0;
      retired_last <= '0;
      retired_before_last <= '0;
    end else begin
      alloc_last_valid <= rt_alloc_valid;
      retired_last <= retire_onehot;
      retired_before_last <= retired_last;
    end
  end

  always_ff @(posedge clk) begin
    alloc_last_index <= rt_alloc_index;
    alloc_last_point <= rt_alloc_order_point;
  end

  // READ TRACKERS
  logic [READ_TRACKERS-1:0] active;
  logic [READ_TRACKERS-1:0] relaxed;
  logic [READ_TRACKERS*WRITE_TRACKERS-1:0] waits_on_flat;

  genvar read;
  generate
    for (read = 0; read < READ_TRACKERS; read = read + 1) begin : g_read
      localparam [RT_INDEX_WIDTH-1:0] INDEX = read;
      logic alloc_here;
      logic [WRITE_TRACKERS-1:0] waits_on;
      logic [WRITE_TRACKERS-1:0] blocking;
      logic [WRITE_TRACKERS-1:0] blocking_shown;
      logic allocated_last;
      logic order_point;

      assign alloc_here = rt_alloc_valid && rt_alloc_index == INDEX;
      assign allocated_last = alloc_last_valid && alloc_last_index == INDEX;
      assign order_point = alloc_here ? rt_alloc_order_point :
          allocated_last ? alloc_last_point : rt_order_point[read];
      assign waits_on = alloc_here ? (rt_alloc_relaxed ? '0 : link_waits_on) :
          waits_on_flat[read*WRITE_TRACKERS+:WRITE_TRACKERS];
      assign blocking = waits_on & live;
      assign blocking_shown = waits_on & (live | (retired_last & ~alloc_onehot) |
          (alloc_here ? '0 : retired_before_last));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          active[read] <= 1'b0;
        end else if (alloc_here) begin
          active[read] <= 1'b1;
        end else if (rt_free_valid && rt_free_index == INDEX) begin
          active[read] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          waits_on_flat[read*WRITE_TRACKERS+:WRITE_TRACKERS] <= '0;
        end else begin
          waits_on_flat[read*WRITE_TRACKERS+:WRITE_TRACKERS] <= waits_on & ~alloc_onehot;
        end
      end

      always_ff @(posedge clk) begin
        if (alloc_here) begin
          relaxed[read] <= rt_alloc_relaxed;
        end
      end

      // ORDERING POINT
      // A write retired in the cycle before shows as committed, and one
      // retired in this cycle does not.
      order_point_after_writes :
      assert property (@(posedge clk) disable iff (!rst_n) !(order_point && blocking != '0))
      else $error("%m: read tracker %0d at its ordering point before its writes %b committed",
                  read, blocking);
      relaxed_at_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(alloc_here && rt_alloc_relaxed && !rt_alloc_order_point))
      else $error("%m: relaxed read tracker %0d not at its ordering point when allocated", read);
      order_point_when_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((alloc_here || active[read]) && blocking_shown == '0 && !order_point))
      else $error("%m: read tracker %0d not at its ordering point after its writes committed", read);
    end
  endgenerate

endmodule

bind iocb_order_table iocb_read_order_checker #(
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS)
) u_read_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wline_id(s_wline_id),
    .s_wline_tag(s_wline_tag),
    .s_wline_stamp(s_wline_stamp),
    .s_rline_valid(s_rline_valid),
    .s_rline_ready(s_rline_ready),
    .s_rline_id(s_rline_id),
    .s_rline_tag(s_rline_tag),
    .s_rline_ido(s_rline_ido),
    .s_rline_stamp(s_rline_stamp),
    .s_read_frontier(s_read_frontier),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .rt_free_valid(rt_free_valid),
    .rt_free_index(rt_free_index),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_index(rt_alloc_index),
    .rt_alloc_relaxed(rt_alloc_relaxed),
    .rt_alloc_order_point(rt_alloc_order_point),
    .rt_order_point(rt_order_point)
);
