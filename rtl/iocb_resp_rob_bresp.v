// B burst table with per-ID order and response merge.
module iocb_resp_rob_bresp #(
    parameter ID_WIDTH = 8,
    parameter B_BURSTS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    s_bburst_valid,
    s_bburst_ready,
    s_bburst_id,
    s_bburst_lines,
    s_bburst_resp,
    s_bburst_atomic,
    s_bburst_index,
    wt_bdone_valid,
    wt_bdone_bidx,
    wt_bdone_resp,
    wt_bdone_rt_index,
    bar_bdone_valid,
    bar_bdone_bidx,
    wlast_valid,
    wlast_bidx,
    m_b_valid,
    m_b_ready,
    m_b_id,
    m_b_resp,
    m_b_atomic,
    m_b_local,
    m_b_rt
);

  `include "iocb_defs.vh"

  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;

  input wire clk;
  input wire rst_n;
  input wire s_bburst_valid;
  output wire s_bburst_ready;
  input wire [ID_WIDTH-1:0] s_bburst_id;
  input wire [LINE_COUNT_WIDTH-1:0] s_bburst_lines;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_bburst_resp;
  input wire s_bburst_atomic;
  output wire [B_INDEX_WIDTH-1:0] s_bburst_index;
  input wire wt_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  input wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;
  input wire bar_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input wire wlast_valid;  // last W beat of the burst taken
  input wire [B_INDEX_WIDTH-1:0] wlast_bidx;
  output wire m_b_valid;
  input wire m_b_ready;
  output wire [ID_WIDTH-1:0] m_b_id;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_b_resp;
  output wire m_b_atomic;
  output wire m_b_local;  // atomic completed locally, no read tracker
  output wire [RT_INDEX_WIDTH-1:0] m_b_rt;

  function [IOCB_AXI_RESP_WIDTH-1:0] worst_resp;
    input [IOCB_AXI_RESP_WIDTH-1:0] first;
    input [IOCB_AXI_RESP_WIDTH-1:0] second;
    begin
      if ((first == IOCB_RESP_DECERR) || (second == IOCB_RESP_DECERR)) begin
        worst_resp = IOCB_RESP_DECERR;
      end else if ((first == IOCB_RESP_SLVERR) || (second == IOCB_RESP_SLVERR)) begin
        worst_resp = IOCB_RESP_SLVERR;
      end else begin
        worst_resp = IOCB_RESP_OKAY;
      end
    end
  endfunction

  // TABLE VECTORS
  wire [B_BURSTS-1:0] valid;
  wire [B_BURSTS-1:0] done;
  wire [B_BURSTS-1:0] wlast;
  wire [B_BURSTS-1:0] send_request;
  wire [B_BURSTS-1:0] head;
  wire [B_BURSTS-1:0] successor_valid;
  wire [B_BURSTS*B_INDEX_WIDTH-1:0] successor_flat;
  wire [B_BURSTS*ID_WIDTH-1:0] id_flat;
  wire [B_BURSTS*IOCB_AXI_RESP_WIDTH-1:0] resp_flat;
  wire [B_BURSTS-1:0] atomic_flags;
  wire [B_BURSTS-1:0] local_flags;
  wire [B_BURSTS*RT_INDEX_WIDTH-1:0] rt_flat;
  wire [B_BURSTS-1:0] id_hit;
  wire [B_BURSTS-1:0] send_grant;
  wire [B_BURSTS-1:0] send_onehot;
  wire [B_BURSTS-1:0] head_set;

  // ALLOCATION
  wire free_valid;
  wire [B_INDEX_WIDTH-1:0] free_index;
  wire alloc;
  wire alloc_head;
  wire send;
  wire [B_INDEX_WIDTH-1:0] send_index;

  assign alloc = s_bburst_valid & free_valid;

  // A burst heads its ID unless an older burst of the ID is still in the
  // table. An older burst whose B leaves in this cycle no longer counts.
  assign alloc_head = ~|(id_hit & ~send_onehot);

  // An entry leaves the table when its B is loaded for sending, and goes back
  // to the free list at the B handshake, so that no more than B_BURSTS bursts
  // wait for their B.
  reg [B_INDEX_WIDTH-1:0] b_index_reg;

  iocb_free_list #(
      .ENTRIES(B_BURSTS)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .take(alloc),
      .freed({{(B_BURSTS-1){1'b0}}, (m_b_valid & m_b_ready)} << b_index_reg),
      .head_valid(free_valid),
      .head_index(free_index)
  );

  // SEND PICK
  reg b_valid_reg;
  reg [ID_WIDTH-1:0] b_id_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] b_resp_reg;
  reg b_atomic_reg;
  reg b_local_reg;
  reg [RT_INDEX_WIDTH-1:0] b_rt_reg;
  reg send_atomic;
  reg send_local;
  reg [RT_INDEX_WIDTH-1:0] send_rt;
  reg [ID_WIDTH-1:0] send_id;
  reg [IOCB_AXI_RESP_WIDTH-1:0] send_resp;
  reg [B_INDEX_WIDTH-1:0] send_successor;
  reg send_successor_valid;
  wire output_free;
  integer select;

  assign output_free = ~b_valid_reg | m_b_ready;

  // A burst without lines, a barrier or a locally completed atomic can be
  // done long before its W beats arrive, so every B also waits for the last
  // beat to leave the W route.
  assign send_request = valid & head & done & wlast;

  iocb_rr_arbiter #(
      .N(B_BURSTS)
  ) u_send_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(send_request),
      .advance(output_free),
      .grant(send_grant)
  );

  assign send = output_free & (|send_request);
  assign send_onehot = send_grant & {B_BURSTS{send}};

  iocb_onehot_encoder #(
      .N(B_BURSTS)
  ) u_send_encoder (
      .onehot(send_grant),
      .index (send_index)
  );

  always @* begin
    send_id = {ID_WIDTH{1'b0}};
    send_resp = {IOCB_AXI_RESP_WIDTH{1'b0}};
    send_successor = {B_INDEX_WIDTH{1'b0}};
    send_successor_valid = 1'b0;
    send_atomic = 1'b0;
    send_local = 1'b0;
    send_rt = {RT_INDEX_WIDTH{1'b0}};
    for (select = 0; select < B_BURSTS; select = select + 1) begin
      send_id = send_id | (id_flat[select*ID_WIDTH+:ID_WIDTH] & {ID_WIDTH{send_grant[select]}});
      send_resp = send_resp | (resp_flat[select*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH] &
          {IOCB_AXI_RESP_WIDTH{send_grant[select]}});
      send_successor = send_successor | (successor_flat[select*B_INDEX_WIDTH+:B_INDEX_WIDTH] &
          {B_INDEX_WIDTH{send_grant[select]}});
      send_successor_valid = send_successor_valid | (successor_valid[select] & send_onehot[select]);
      send_atomic = send_atomic | (atomic_flags[select] & send_grant[select]);
      send_local = send_local | (local_flags[select] & send_grant[select]);
      send_rt = send_rt | (rt_flat[select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
          {RT_INDEX_WIDTH{send_grant[select]}});
    end
  end

  // ENTRIES
  genvar entry;
  generate
    for (entry = 0; entry < B_BURSTS; entry = entry + 1) begin : g_entry
      localparam [B_INDEX_WIDTH-1:0] ENTRY_INDEX = entry;
      reg valid_reg;
      reg [ID_WIDTH-1:0] id_reg;
      reg [LINE_COUNT_WIDTH-1:0] lines_reg;  // lines not yet done
      reg [IOCB_AXI_RESP_WIDTH-1:0] resp_reg;
      reg tail_reg;  // youngest burst of its ID
      reg head_reg;  // oldest burst of its ID
      reg successor_valid_reg;
      reg [B_INDEX_WIDTH-1:0] successor_reg;
      reg atomic_reg;
      reg local_reg;
      reg wlast_reg;
      reg [RT_INDEX_WIDTH-1:0] rt_reg;
      wire alloc_hit;
      wire write_hit;
      wire barrier_hit;
      wire wlast_hit;
      wire [LINE_COUNT_WIDTH-1:0] lines_done;
      wire [IOCB_AXI_RESP_WIDTH-1:0] merged_resp;

      assign alloc_hit = alloc & (free_index == ENTRY_INDEX);
      assign write_hit = wt_bdone_valid & (wt_bdone_bidx == ENTRY_INDEX);
      assign barrier_hit = bar_bdone_valid & (bar_bdone_bidx == ENTRY_INDEX);
      assign wlast_hit = wlast_valid & (wlast_bidx == ENTRY_INDEX);
      assign lines_done = {
        {(LINE_COUNT_WIDTH - 2) {1'b0}}, write_hit & barrier_hit, write_hit ^ barrier_hit
      };

      assign merged_resp = worst_resp(resp_reg, wt_bdone_resp);
      assign id_hit[entry] = valid_reg & tail_reg & (id_reg == s_bburst_id);
      assign head_set[entry] = send_successor_valid & (send_successor == ENTRY_INDEX);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          tail_reg <= 1'b0;
          head_reg <= 1'b0;
          successor_valid_reg <= 1'b0;
        end else if (alloc_hit) begin
          valid_reg <= 1'b1;
          tail_reg <= 1'b1;
          head_reg <= alloc_head;
          successor_valid_reg <= 1'b0;
        end else if (send_onehot[entry]) begin
          valid_reg <= 1'b0;
          tail_reg <= 1'b0;
          head_reg <= 1'b0;
          successor_valid_reg <= 1'b0;
        end else begin
          if (alloc & id_hit[entry]) begin
            tail_reg <= 1'b0;
            successor_valid_reg <= 1'b1;
          end
          if (head_set[entry]) begin
            head_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          id_reg <= {ID_WIDTH{1'b0}};
          lines_reg <= {LINE_COUNT_WIDTH{1'b0}};
          resp_reg <= IOCB_RESP_OKAY;
          successor_reg <= {B_INDEX_WIDTH{1'b0}};
          atomic_reg <= 1'b0;
          local_reg <= 1'b0;
          wlast_reg <= 1'b0;
          rt_reg <= {RT_INDEX_WIDTH{1'b0}};
        end else if (alloc_hit) begin
          id_reg <= s_bburst_id;
          lines_reg <= s_bburst_lines;
          resp_reg <= s_bburst_resp;
          atomic_reg <= s_bburst_atomic;
          local_reg <= s_bburst_lines == {LINE_COUNT_WIDTH{1'b0}};
          wlast_reg <= 1'b0;
        end else begin
          lines_reg <= lines_reg - lines_done;
          if (wlast_hit) begin
            wlast_reg <= 1'b1;
          end
          if (write_hit) begin
            resp_reg <= merged_resp;
            rt_reg <= wt_bdone_rt_index;
          end
          if (alloc & id_hit[entry]) begin
            successor_reg <= free_index;
          end
        end
      end

      assign valid[entry] = valid_reg;
      assign head[entry] = head_reg;
      assign done[entry] = lines_reg == {LINE_COUNT_WIDTH{1'b0}};
      assign wlast[entry] = wlast_reg;
      assign successor_valid[entry] = successor_valid_reg;
      assign successor_flat[entry*B_INDEX_WIDTH+:B_INDEX_WIDTH] = successor_reg;
      assign id_flat[entry*ID_WIDTH+:ID_WIDTH] = id_reg;
      assign resp_flat[entry*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH] = resp_reg;
      assign atomic_flags[entry] = atomic_reg;
      assign local_flags[entry] = local_reg;
      assign rt_flat[entry*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] = rt_reg;
    end
  endgenerate

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_id_reg <= {ID_WIDTH{1'b0}};
      b_resp_reg <= IOCB_RESP_OKAY;
      b_index_reg <= {B_INDEX_WIDTH{1'b0}};
      b_atomic_reg <= 1'b0;
      b_local_reg <= 1'b0;
      b_rt_reg <= {RT_INDEX_WIDTH{1'b0}};
    end else if (output_free) begin
      b_valid_reg <= send;
      if (send) begin
        b_id_reg <= send_id;
        b_resp_reg <= send_resp;
        b_atomic_reg <= send_atomic;
        b_local_reg <= send_local;
        b_rt_reg <= send_rt;
        b_index_reg <= send_index;
      end
    end
  end

  assign s_bburst_ready = free_valid;
  assign s_bburst_index = free_index;
  assign m_b_valid = b_valid_reg;
  assign m_b_id = b_id_reg;
  assign m_b_resp = b_resp_reg;
  assign m_b_atomic = b_atomic_reg;
  assign m_b_local = b_local_reg;
  assign m_b_rt = b_rt_reg;

endmodule
