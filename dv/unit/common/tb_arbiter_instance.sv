module tb_arbiter_instance #(
    parameter int N = 4
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output logic covered
);

  logic [N-1:0] request;
  logic         advance;
  logic [N-1:0] grant;
  int           pointer;
  int           density;
  int           grants_seen[N];

  iocb_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] bits, input int start);
    for (int offset = 0; offset < N; offset++) begin
      if (bits[(start+offset)%N]) begin
        return N'(1) << ((start + offset) % N);
      end
    end
    return '0;
  endfunction

  initial begin
    errors  = 0;
    pointer = 0;
    request = '0;
    advance = 1'b0;
    foreach (grants_seen[requester]) begin
      grants_seen[requester] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer = 0;
    end else begin
      if (grant !== expected_grant(request, pointer)) begin
        errors++;
        $display("%m: grant %b for request %b from %0d", grant, request, pointer);
      end
      if (advance && request != '0) begin
        for (int requester = 0; requester < N; requester++) begin
          if (grant[requester]) begin
            pointer = (requester + 1) % N;
            grants_seen[requester]++;
          end
        end
      end
    end

    density = int'($urandom_range(3));
    for (int requester = 0; requester < N; requester++) begin
      request[requester] <= ($urandom_range(density) == 0);
    end
    advance <= $urandom_range(1) == 0;
  end

  always @* begin
    covered = 1'b1;
    foreach (grants_seen[requester]) begin
      if (grants_seen[requester] == 0) begin
        covered = 1'b0;
      end
    end
  end

endmodule
