module tb_stream_harness #(
    parameter int WIDTH = 16
) (
    input logic clk,
    input logic rst_n,
    input int   source_percent,
    input int   sink_percent,

    output logic             s_valid,
    input  logic             s_ready,
    output logic [WIDTH-1:0] s_data,

    input  logic             m_valid,
    output logic             m_ready,
    input  logic [WIDTH-1:0] m_data,

    output int occupancy,
    output int delivered,
    output int errors
);

  logic [WIDTH-1:0] expected     [$];
  logic             in_reset_reg;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  function automatic logic chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  initial begin
    errors = 0;
    delivered = 0;
    in_reset_reg = 1'b1;
    s_valid = 1'b0;
    m_ready = 1'b0;
  end

  assign occupancy = expected.size();

  // Handshakes are sampled before the new source and sink values are driven.
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      s_valid <= 1'b0;
      m_ready <= chance(sink_percent);
    end else begin
      if (in_reset_reg && (s_ready || m_valid)) begin
        errors++;
        $display("%m: ready %0b or valid %0b in the first cycle after reset", s_ready, m_valid);
      end

      if (m_valid && m_ready) begin
        delivered++;
        if (expected.size() == 0) begin
          errors++;
          $display("%m: output %h with nothing outstanding", m_data);
        end else begin
          if (m_data !== expected[0]) begin
            errors++;
            $display("%m: output %h, expected %h", m_data, expected[0]);
          end
          void'(expected.pop_front());
        end
      end

      if (s_valid && s_ready) begin
        expected.push_back(s_data);
      end

      if (!s_valid || s_ready) begin
        s_valid <= chance(source_percent);
        s_data  <= random_data();
      end
      m_ready <= chance(sink_percent);
    end
    in_reset_reg <= !rst_n;
  end

endmodule
