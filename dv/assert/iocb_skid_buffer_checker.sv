module iocb_skid_buffer_checker #(
    parameter WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int ENTRIES = 2;

  logic             s_fire;
  logic             m_fire;
  int               occupancy;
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
      occupancy <= 0;
      in_flight.delete();
      reset_seen <= 1'b1;
    end else begin
      occupancy <= occupancy + int'(s_fire) - int'(m_fire);
      if (m_fire) begin
        if (in_flight.size() == 0) begin
          $error("%m: output taken with nothing stored");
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
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      occupancy <= ENTRIES && (occupancy < ENTRIES || !s_ready))
  else $error("%m: more than %0d entries accepted", ENTRIES);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      occupancy >= 0 && (m_valid == (occupancy != 0)))
  else $error("%m: output valid does not match %0d stored entries", occupancy);

  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(!rst_n) |-> !s_ready && !m_valid)
  else $error("%m: ready or valid asserted in the cycle after reset");

endmodule
