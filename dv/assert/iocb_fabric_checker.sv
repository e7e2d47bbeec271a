module iocb_fabric_checker #(
    parameter SNOOP_DEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       m_fab_link_req,
    input logic       m_fab_link_ack,
    input logic       m_fab_rreq_valid,
    input logic       m_fab_rreq_credit,
    input logic       m_fab_wreq_valid,
    input logic       m_fab_wreq_credit,
    input logic       m_fab_dat_valid,
    input logic       m_fab_dat_credit,
    input logic       m_fab_rsp_valid,
    input logic [3:0] m_fab_rsp_opcode,
    input logic       m_fab_rsp_credit,
    input logic       s_fab_snp_valid,
    input logic       s_fab_snp_credit,
    input logic       s_fab_rsp_valid,
    input logic       s_fab_rsp_credit,
    input logic       s_fab_dat_valid,
    input logic       s_fab_dat_credit
);

  localparam int COUNT_WIDTH = 10;
  localparam logic [COUNT_WIDTH-1:0] BRIDGE_IN_CREDITS = 16;
  localparam logic [3:0] SNOOP_INVALID = 4'h1;
  localparam logic [3:0] SNOOP_RELEASED = 4'h2;
  localparam logic [3:0] GRANT_ACK = 4'h3;

  logic link_up;
  logic snoop_response;
  logic in_reset_reg;
  logic armed;

  // Registered outputs keep their power-up value until the first edge, and
  // the simulator may randomize every initial value, so the reset checks
  // start at the third edge.
  initial begin
    armed = 1'b0;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  assign link_up = m_fab_link_req && m_fab_link_ack;
  assign snoop_response = m_fab_rsp_valid
      && (m_fab_rsp_opcode == SNOOP_INVALID || m_fab_rsp_opcode == SNOOP_RELEASED);

  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end

  // CREDITS IN HAND
  // Each count holds the credits of the cycle, so a pulse counts from the
  // next cycle. Every count restarts at zero while the link is down.
  logic [COUNT_WIDTH-1:0] rreq_hand;    // bridge, read lane
  logic [COUNT_WIDTH-1:0] wreq_hand;    // bridge, write lane
  logic [COUNT_WIDTH-1:0] dat_hand;     // bridge, data out
  logic [COUNT_WIDTH-1:0] rsp_hand;     // bridge, response out
  logic [COUNT_WIDTH-1:0] snp_hand;     // home, snoop
  logic [COUNT_WIDTH-1:0] rsp_in_hand;  // home, response in
  logic [COUNT_WIDTH-1:0] dat_in_hand;  // home, data in
  logic [COUNT_WIDTH-1:0] snoop_open;   // snoop credits given minus snoop responses

  function automatic logic [COUNT_WIDTH-1:0] next_count(logic [COUNT_WIDTH-1:0] count, logic up,
                                                        logic add, logic remove);
    if (!up) return '0;
    return count + COUNT_WIDTH'(add) - COUNT_WIDTH'(remove);
  endfunction

  always @(posedge clk) begin
    rreq_hand <= next_count(rreq_hand, link_up, m_fab_rreq_credit, m_fab_rreq_valid);
    wreq_hand <= next_count(wreq_hand, link_up, m_fab_wreq_credit, m_fab_wreq_valid);
    dat_hand <= next_count(dat_hand, link_up, m_fab_dat_credit, m_fab_dat_valid);
    rsp_hand <= next_count(rsp_hand, link_up, m_fab_rsp_credit, m_fab_rsp_valid);
    snp_hand <= next_count(snp_hand, link_up, s_fab_snp_credit, s_fab_snp_valid);
    rsp_in_hand <= next_count(rsp_in_hand, link_up, s_fab_rsp_credit, s_fab_rsp_valid);
    dat_in_hand <= next_count(dat_in_hand, link_up, s_fab_dat_credit, s_fab_dat_valid);
    snoop_open <= next_count(snoop_open, link_up, s_fab_snp_credit, snoop_response);
  end

  // LINK
  assert property (@(posedge clk) armed && !rst_n && in_reset_reg |-> !m_fab_link_req)
  else $error("%m: link request high in reset");

  assert property (@(posedge clk) armed && rst_n && $past(rst_n) |-> m_fab_link_req)
  else $error("%m: link request low after reset");

  assert property (@(posedge clk) armed && m_fab_link_ack |-> $past(m_fab_link_req))
  else $error("%m: link acknowledge without a link request in the cycle before");

  // NO MESSAGE WHILE THE LINK IS DOWN
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fab_rreq_valid || m_fab_wreq_valid || m_fab_dat_valid || m_fab_rsp_valid |-> link_up)
  else $error("%m: bridge message while the link is down");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_fab_snp_credit || s_fab_rsp_credit || s_fab_dat_credit |-> link_up)
  else $error("%m: bridge credit pulse while the link is down");

  // NO CREDIT RETURN IN RESET
  assert property (@(posedge clk)
      armed && !rst_n && in_reset_reg |-> !s_fab_snp_credit && !s_fab_rsp_credit && !s_fab_dat_credit)
  else $error("%m: bridge credit pulse in reset");

  // BRIDGE MESSAGES USE A CREDIT
  assert property (@(posedge clk) disable iff (!rst_n) m_fab_rreq_valid |-> rreq_hand != 0)
  else $error("%m: read lane request without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) m_fab_wreq_valid |-> wreq_hand != 0)
  else $error("%m: write lane request without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) m_fab_dat_valid |-> dat_hand != 0)
  else $error("%m: data message without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) m_fab_rsp_valid |-> rsp_hand != 0)
  else $error("%m: response without a credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_fab_rsp_valid && m_fab_rsp_opcode == GRANT_ACK |-> rsp_hand > COUNT_WIDTH'(SNOOP_DEPTH))
  else $error("%m: GRANT_ACK sent on a response credit reserved for snoops");

  assert property (@(posedge clk) disable iff (!rst_n) snoop_response |-> snoop_open != 0)
  else $error("%m: snoop response with no snoop credit open");

  // BRIDGE CREDIT LIMITS
  assert property (@(posedge clk) disable iff (!rst_n) snoop_open <= COUNT_WIDTH'(SNOOP_DEPTH))
  else $error("%m: more snoop credits open than SNOOP_DEPTH");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_in_hand <= BRIDGE_IN_CREDITS)
  else $error("%m: more than 16 response credits given");

  assert property (@(posedge clk) disable iff (!rst_n) dat_in_hand <= BRIDGE_IN_CREDITS)
  else $error("%m: more than 16 data credits given");

  // HOME MESSAGES USE A CREDIT
  assert property (@(posedge clk) disable iff (!rst_n) s_fab_snp_valid |-> snp_hand != 0)
  else $error("%m: home sent a snoop without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) s_fab_rsp_valid |-> rsp_in_hand != 0)
  else $error("%m: home sent a response without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) s_fab_dat_valid |-> dat_in_hand != 0)
  else $error("%m: home sent a data message without a credit");

endmodule

bind iocb_top iocb_fabric_checker #(
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_fabric_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_fab_link_req   (m_fab_link_req),
    .m_fab_link_ack   (m_fab_link_ack),
    .m_fab_rreq_valid (m_fab_rreq_valid),
    .m_fab_rreq_credit(m_fab_rreq_credit),
    .m_fab_wreq_valid (m_fab_wreq_valid),
    .m_fab_wreq_credit(m_fab_wreq_credit),
    .m_fab_dat_valid  (m_fab_dat_valid),
    .m_fab_dat_credit (m_fab_dat_credit),
    .m_fab_rsp_valid  (m_fab_rsp_valid),
    .m_fab_rsp_opcode (m_fab_rsp_opcode),
    .m_fab_rsp_credit (m_fab_rsp_credit),
    .s_fab_snp_valid  (s_fab_snp_valid),
    .s_fab_snp_credit (s_fab_snp_credit),
    .s_fab_rsp_valid  (s_fab_rsp_valid),
    .s_fab_rsp_credit (s_fab_rsp_credit),
    .s_fab_dat_valid  (s_fab_dat_valid),
    .s_fab_dat_credit (s_fab_dat_credit)
);
