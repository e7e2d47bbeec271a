module iocb_fifo_checker #(
    parameter WIDTH       = 8,
    parameter DEPTH       = 4,
    parameter COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic             s_fire;
  logic             m_fire;
  logic [WIDTH-1:0] in_flight  [$];
  logic             reset_seen;

  assign s_fire = s_valid && s_ready;
  assign m_fire = m_valid && m_ready;

  initial begin
    reset_seen = 1'b0;
  end

  // SHADOW CONTENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight.delete();
      reset_seen <= 1'b1;
    end else begin
      if (m_fire) begin
        if (in_flight.size() == 0) begin
          $error("%m: pop from an empty FIFO");
        end else begin
          if (m_data !== in_flight[0]) begin
            $error("%m: output %h does not match stored %h", m_data, in_flight[0]);
          end
          void'(in_flight.pop_front());
        end
      end
      if (s_fire) begin
        in_flight.push_back(s_data);
      end
    end
  end

  // HANDSHAKES
  input_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("%m: input valid dropped or data changed while stalled");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("%m: output valid dropped or data changed while stalled");

  // OCCUPANCY
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(count) == in_flight.size())
  else $error("%m: count %0d with %0d entries stored", count, in_flight.size());

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(count) <= DEPTH && (s_ready == (int'(count) != DEPTH) || $past(
      !rst_n
  )))
  else $error("%m: ready %0b at count %0d of %0d", s_ready, count, DEPTH);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_valid == (count != 0))
  else $error("%m: valid %0b at count %0d", m_valid, count);

  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(!rst_n) |-> !s_ready && !m_valid)
  else $error("%m: ready or valid asserted in the cycle after reset");

endmodule
