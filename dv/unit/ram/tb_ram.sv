module tb_ram;

  logic clk;
  logic start;
  logic [7:0] done;
  int errors[8];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Flop array, a small array in one shallow macro, one full shallow macro,
  // one deep macro, deep macros across columns, banks of deep macros, shallow
  // macros with unused rows, and a width that leaves part of a column unused.
  tb_ram_shape #(
      .WIDTH(32),
      .DEPTH(6)
  ) u_flops (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_shape #(
      .WIDTH(64),
      .DEPTH(16)
  ) u_small_array (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_shape #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_full_shallow (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_shape #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_single_macro (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_shape #(
      .WIDTH(512),
      .DEPTH(128)
  ) u_line_rows (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_shape #(
      .WIDTH(128),
      .DEPTH(1024)
  ) u_banks (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_shape #(
      .WIDTH(512),
      .DEPTH(16)
  ) u_shallow (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_shape #(
      .WIDTH(40),
      .DEPTH(200)
  ) u_odd (
      .clk   (clk),
      .start (start),
      .done  (done[7]),
      .errors(errors[7])
  );

  initial begin
    int total;
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[shape]) begin
      total += errors[shape];
    end
    if (total == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL %0d mismatches", total);
    end
    $finish;
  end

endmodule
