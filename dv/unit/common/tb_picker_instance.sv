module tb_picker_instance #(
    parameter int N     = 8,
    parameter int GROUP = 16
) (
    input  logic clk,
    output int   errors,
    output logic covered
);

  logic [N-1:0] request;
  logic [N-1:0] grant;
  logic         valid;
  int           lowest;
  int           top_grants;

  iocb_priority_picker #(
      .N    (N),
      .GROUP(GROUP)
  ) u_picker (
      .request(request),
      .grant  (grant),
      .valid  (valid)
  );

  initial begin
    errors = 0;
    top_grants = 0;
    request = '0;
  end

  // Requests are sparse enough that every index is the lowest now and then.
  always @(posedge clk) begin
    int spread;
    spread = (N == 1) ? 0 : int'($urandom_range(N - 1));
    for (int position = 0; position < N; position++) begin
      request[position] <= ($urandom_range(spread) == 0) && ($urandom_range(3) != 0);
    end
  end

  always @(negedge clk) begin
    lowest = -1;
    for (int position = N - 1; position >= 0; position--) begin
      if (request[position]) begin
        lowest = position;
      end
    end
    if (valid !== (lowest >= 0) || grant !== ((lowest >= 0) ? (N'(1) << lowest) : '0)) begin
      errors++;
      $display("%m: request %h gave grant %h valid %0b", request, grant, valid);
    end
    if (lowest == N - 1) begin
      top_grants++;
    end
  end

  assign covered = top_grants != 0;

endmodule
