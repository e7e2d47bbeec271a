module iocb_bresp_checker #(
    parameter ID_WIDTH = 8,
    parameter B_BURSTS = 128
) (
    clk,
    rst_n,
    s_bburst_valid,
    s_bburst_ready,
    s_bburst_id,
    s_bburst_lines,
    s_bburst_index,
    wt_bdone_valid,
    wt_bdone_bidx,
    bar_bdone_valid,
    bar_bdone_bidx,
    wlast_valid,
    wlast_bidx,
    send_onehot,
    table_valid,
    table_done,
    table_wlast,
    table_head,
    table_id_flat,
    free_available,
    free_head_valid,
    free_head_index,
    b_index,
    m_b_valid,
    m_b_ready,
    m_b_id
);

  `include "iocb_defs.vh"

  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;
  localparam IDS = 1 << ID_WIDTH;
  localparam OUTSTANDING_WIDTH = $clog2(B_BURSTS + 2) + 1;

  input logic clk;
  input logic rst_n;
  input logic s_bburst_valid;
  input logic s_bburst_ready;
  input logic [ID_WIDTH-1:0] s_bburst_id;
  input logic [LINE_COUNT_WIDTH-1:0] s_bburst_lines;
  input logic [B_INDEX_WIDTH-1:0] s_bburst_index;
  input logic wt_bdone_valid;
  input logic [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  input logic bar_bdone_valid;
  input logic [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input logic wlast_valid;
  input logic [B_INDEX_WIDTH-1:0] wlast_bidx;
  input logic [B_BURSTS-1:0] send_onehot;
  input logic [B_BURSTS-1:0] table_valid;
  input logic [B_BURSTS-1:0] table_done;
  input logic [B_BURSTS-1:0] table_wlast;
  input logic [B_BURSTS-1:0] table_head;
  input logic [B_BURSTS*ID_WIDTH-1:0] table_id_flat;
  input logic [B_BURSTS-1:0] free_available;
  input logic free_head_valid;
  input logic [B_INDEX_WIDTH-1:0] free_head_index;
  input logic [B_INDEX_WIDTH-1:0] b_index;
  input logic m_b_valid;
  input logic m_b_ready;
  input logic [ID_WIDTH-1:0] m_b_id;

  logic accept;
  logic b_handshake;
  logic [B_BURSTS-1:0] accept_onehot;
  logic [B_BURSTS-1:0] live;  // accepted, B not yet loaded
  logic [B_BURSTS*ID_WIDTH-1:0] id_flat;
  logic [B_BURSTS*B_BURSTS-1:0] older_flat;  // bit e*N+o: o accepted before e

  assign accept = s_bburst_valid && s_bburst_ready;
  assign b_handshake = m_b_valid && m_b_ready;
  assign accept_onehot = {{(B_BURSTS - 1) {1'b0}}, accept} << s_bburst_index;

  // BURSTS PER ID
  // Bursts accepted minus B handshakes, so a B never answers a burst twice.
  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_id
      localparam [ID_WIDTH-1:0] ID_VALUE = id;
      logic [OUTSTANDING_WIDTH-1:0] outstanding;
      logic accept_here;
      logic b_here;

      assign accept_here = accept && s_bburst_id == ID_VALUE;
      assign b_here = b_handshake && m_b_id == ID_VALUE;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= '0;
        end else begin
          outstanding <= outstanding + OUTSTANDING_WIDTH'(accept_here) - OUTSTANDING_WIDTH'(b_here);
        end
      end

      logic [OUTSTANDING_WIDTH-1:0] waiting;  // bursts of the ID in the table or the B register

      always_comb begin
        waiting = OUTSTANDING_WIDTH'(m_b_valid && m_b_id == ID_VALUE);
        for (int slot = 0; slot < B_BURSTS; slot++) begin
          waiting = waiting + OUTSTANDING_WIDTH'(live[slot] &&
              id_flat[slot*ID_WIDTH+:ID_WIDTH] == ID_VALUE);
        end
      end

      b_for_accepted_burst :
      assert property (@(posedge clk) disable iff (!rst_n) !(b_here && outstanding == '0));
      bursts_accounted :
      assert property (@(posedge clk) disable iff (!rst_n) outstanding == waiting);
    end
  endgenerate

  // ENTRIES
  genvar entry;
  generate
    for (entry = 0; entry < B_BURSTS; entry = entry + 1) begin : g_entry
      localparam [B_INDEX_WIDTH-1:0] INDEX = entry;
      logic live_reg;
      logic [LINE_COUNT_WIDTH-1:0] remaining;  // lines not yet done
      logic w_taken;  // last W beat taken
      logic [B_BURSTS-1:0] older_row;
      logic accept_here;
      logic [1:0] done_here;

      assign accept_here = accept && s_bburst_index == INDEX;
      assign done_here = 2'(wt_bdone_valid && wt_bdone_bidx == INDEX) +
          2'(bar_bdone_valid && bar_bdone_bidx == INDEX);
      assign older_flat[entry*B_BURSTS+:B_BURSTS] = older_row;
      assign live[entry] = live_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live_reg <= 1'b0;
          remaining <= '0;
          older_row <= '0;
        end else if (accept_here) begin
          live_reg <= 1'b1;
          remaining <= s_bburst_lines;
          older_row <= live & ~send_onehot;
        end else begin
          live_reg <= live_reg && !send_onehot[entry];
          remaining <= remaining - LINE_COUNT_WIDTH'(done_here);
          older_row <= older_row & ~send_onehot & ~accept_onehot;
        end
      end

      always_ff @(posedge clk) begin
        if (accept_here) begin
          id_flat[entry*ID_WIDTH+:ID_WIDTH] <= s_bburst_id;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || accept_here) begin
          w_taken <= 1'b0;
        end else if (wlast_valid && wlast_bidx == INDEX && live_reg) begin
          w_taken <= 1'b1;
        end
      end

      logic older_waiting;

      always_comb begin
        older_waiting = 1'b0;
        for (int slot = 0; slot < B_BURSTS; slot++) begin
          if (slot != entry && live[slot] && older_row[slot] &&
              id_flat[slot*ID_WIDTH+:ID_WIDTH] == id_flat[entry*ID_WIDTH+:ID_WIDTH]) begin
            older_waiting = 1'b1;
          end
        end
      end

      // Every entry is free, at the free-list head, waiting or in the B
      // register, and exactly one of these.
      logic [2:0] places;

      assign places = 3'(free_available[entry]) + 3'(free_head_valid && free_head_index == INDEX) +
          3'(live[entry]) + 3'(m_b_valid && b_index == INDEX);

      entry_in_one_place :
      assert property (@(posedge clk) disable iff (!rst_n) places == 3'd1);

      // The table agrees with the bursts accepted and the lines done.
      table_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          table_valid[entry] == live[entry] && !(live[entry] &&
          (table_done[entry] != (remaining == '0) ||
           table_id_flat[entry*ID_WIDTH+:ID_WIDTH] != id_flat[entry*ID_WIDTH+:ID_WIDTH] ||
           table_head[entry] == older_waiting)));

      b_once_per_burst :
      assert property (@(posedge clk) disable iff (!rst_n) !(send_onehot[entry] && !live[entry]));
      b_after_every_line :
      assert property (@(posedge clk) disable iff (!rst_n) !(send_onehot[entry] && remaining != '0));
      wlast_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[entry] && table_wlast[entry] != w_taken));
      b_after_last_w_beat :
      assert property (@(posedge clk) disable iff (!rst_n) !(send_onehot[entry] && !w_taken));

      b_in_id_order :
      assert property (@(posedge clk) disable iff (!rst_n) !(send_onehot[entry] && older_waiting));
    end
  endgenerate

endmodule

bind iocb_resp_rob_bresp iocb_bresp_checker #(
    .ID_WIDTH(ID_WIDTH),
    .B_BURSTS(B_BURSTS)
) u_bresp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_bburst_valid(s_bburst_valid),
    .s_bburst_ready(s_bburst_ready),
    .s_bburst_id(s_bburst_id),
    .s_bburst_lines(s_bburst_lines),
    .s_bburst_index(s_bburst_index),
    .wt_bdone_valid(wt_bdone_valid),
    .wt_bdone_bidx(wt_bdone_bidx),
    .bar_bdone_valid(bar_bdone_valid),
    .bar_bdone_bidx(bar_bdone_bidx),
    .wlast_valid(wlast_valid),
    .wlast_bidx(wlast_bidx),
    .send_onehot(send_onehot),
    .table_valid(valid),
    .table_done(done),
    .table_wlast(wlast),
    .table_head(head),
    .table_id_flat(id_flat),
    .free_available(u_free_list.available_reg),
    .free_head_valid(free_valid),
    .free_head_index(free_index),
    .b_index(b_index_reg),
    .m_b_valid(m_b_valid),
    .m_b_ready(m_b_ready),
    .m_b_id(m_b_id)
);
