module tb_common;

  localparam int SKID_WIDTH = 16;
  localparam int SMALL_FIFO_DEPTH = 2;
  localparam int ODD_FIFO_DEPTH = 5;
  localparam int DEEP_FIFO_DEPTH = 16;
  localparam int FLOW_CYCLES = 400;
  localparam int RANDOM_CYCLES = 20000;

  logic clk;
  logic rst_n;
  int   source_percent;
  int   sink_percent;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // SKID BUFFER
  logic                  skid_s_valid;
  logic                  skid_s_ready;
  logic [SKID_WIDTH-1:0] skid_s_data;
  logic                  skid_m_valid;
  logic                  skid_m_ready;
  logic [SKID_WIDTH-1:0] skid_m_data;
  int                    skid_occupancy;
  int                    skid_delivered;
  int                    skid_errors;

  iocb_skid_buffer #(
      .WIDTH(SKID_WIDTH)
  ) u_skid_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(skid_s_valid),
      .s_ready(skid_s_ready),
      .s_data (skid_s_data),
      .m_valid(skid_m_valid),
      .m_ready(skid_m_ready),
      .m_data (skid_m_data)
  );

  tb_stream_harness #(
      .WIDTH(SKID_WIDTH)
  ) u_skid_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_percent(source_percent),
      .sink_percent  (sink_percent),
      .s_valid       (skid_s_valid),
      .s_ready       (skid_s_ready),
      .s_data        (skid_s_data),
      .m_valid       (skid_m_valid),
      .m_ready       (skid_m_ready),
      .m_data        (skid_m_data),
      .occupancy     (skid_occupancy),
      .delivered     (skid_delivered),
      .errors        (skid_errors)
  );

  // FIFOS
  int fifo_occupancy[3];
  int fifo_delivered[3];
  int fifo_errors[3];
  int fifo_count[3];
  int fifo_depth[3];
  logic [2:0] fifo_s_ready;

  tb_fifo_instance #(
      .WIDTH(8),
      .DEPTH(SMALL_FIFO_DEPTH)
  ) u_small_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_percent(source_percent),
      .sink_percent  (sink_percent),
      .s_ready       (fifo_s_ready[0]),
      .count         (fifo_count[0]),
      .occupancy     (fifo_occupancy[0]),
      .delivered     (fifo_delivered[0]),
      .errors        (fifo_errors[0])
  );

  tb_fifo_instance #(
      .WIDTH(16),
      .DEPTH(ODD_FIFO_DEPTH)
  ) u_odd_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_percent(source_percent),
      .sink_percent  (sink_percent),
      .s_ready       (fifo_s_ready[1]),
      .count         (fifo_count[1]),
      .occupancy     (fifo_occupancy[1]),
      .delivered     (fifo_delivered[1]),
      .errors        (fifo_errors[1])
  );

  tb_fifo_instance #(
      .WIDTH(72),
      .DEPTH(DEEP_FIFO_DEPTH)
  ) u_deep_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_percent(source_percent),
      .sink_percent  (sink_percent),
      .s_ready       (fifo_s_ready[2]),
      .count         (fifo_count[2]),
      .occupancy     (fifo_occupancy[2]),
      .delivered     (fifo_delivered[2]),
      .errors        (fifo_errors[2])
  );

  assign fifo_depth[0] = SMALL_FIFO_DEPTH;
  assign fifo_depth[1] = ODD_FIFO_DEPTH;
  assign fifo_depth[2] = DEEP_FIFO_DEPTH;

  // The count must follow the accepted and delivered items, and ready must
  // fall exactly at full.
  int   fifo_full_seen  [3];
  logic after_reset_reg;

  always @(posedge clk) begin
    after_reset_reg <= !rst_n;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (skid_occupancy > 2) begin
        errors++;
        $display("skid buffer holds %0d items", skid_occupancy);
      end
      for (int fifo = 0; fifo < 3; fifo++) begin
        if (fifo_count[fifo] != fifo_occupancy[fifo]) begin
          errors++;
          $display("FIFO %0d count %0d, expected %0d", fifo, fifo_count[fifo],
                   fifo_occupancy[fifo]);
        end
        if (fifo_occupancy[fifo] == fifo_depth[fifo]) begin
          fifo_full_seen[fifo]++;
          if (fifo_s_ready[fifo]) begin
            errors++;
            $display("FIFO %0d ready while full", fifo);
          end
        end else if (!fifo_s_ready[fifo] && !after_reset_reg) begin
          errors++;
          $display("FIFO %0d not ready at %0d of %0d", fifo, fifo_occupancy[fifo],
                   fifo_depth[fifo]);
        end
      end
    end
  end

  // ROUND-ROBIN ARBITERS
  int arbiter_errors[2];
  logic [1:0] arbiter_covered;

  tb_arbiter_instance #(
      .N(5)
  ) u_arbiter_5 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors (arbiter_errors[0]),
      .covered(arbiter_covered[0])
  );

  tb_arbiter_instance #(
      .N(16)
  ) u_arbiter_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors (arbiter_errors[1]),
      .covered(arbiter_covered[1])
  );

  // PICKERS AND ENCODERS
  int picker_errors[8];
  logic [7:0] picker_covered;
  int encoder_errors[4];

  tb_picker_instance #(
      .N    (1),
      .GROUP(16)
  ) u_picker_1 (
      .clk    (clk),
      .errors (picker_errors[0]),
      .covered(picker_covered[0])
  );

  tb_picker_instance #(
      .N    (8),
      .GROUP(16)
  ) u_picker_8 (
      .clk    (clk),
      .errors (picker_errors[1]),
      .covered(picker_covered[1])
  );

  tb_picker_instance #(
      .N    (32),
      .GROUP(16)
  ) u_picker_32 (
      .clk    (clk),
      .errors (picker_errors[2]),
      .covered(picker_covered[2])
  );

  tb_picker_instance #(
      .N    (33),
      .GROUP(16)
  ) u_picker_33 (
      .clk    (clk),
      .errors (picker_errors[3]),
      .covered(picker_covered[3])
  );

  tb_picker_instance #(
      .N    (40),
      .GROUP(16)
  ) u_picker_40 (
      .clk    (clk),
      .errors (picker_errors[4]),
      .covered(picker_covered[4])
  );

  tb_picker_instance #(
      .N    (128),
      .GROUP(16)
  ) u_picker_128 (
      .clk    (clk),
      .errors (picker_errors[5]),
      .covered(picker_covered[5])
  );

  tb_picker_instance #(
      .N    (256),
      .GROUP(16)
  ) u_picker_256 (
      .clk    (clk),
      .errors (picker_errors[6]),
      .covered(picker_covered[6])
  );

  tb_picker_instance #(
      .N    (256),
      .GROUP(32)
  ) u_picker_256_wide (
      .clk    (clk),
      .errors (picker_errors[7]),
      .covered(picker_covered[7])
  );

  tb_encoder_instance #(
      .N(1)
  ) u_encoder_1 (
      .clk   (clk),
      .errors(encoder_errors[0])
  );

  tb_encoder_instance #(
      .N(5)
  ) u_encoder_5 (
      .clk   (clk),
      .errors(encoder_errors[1])
  );

  tb_encoder_instance #(
      .N(64)
  ) u_encoder_64 (
      .clk   (clk),
      .errors(encoder_errors[2])
  );

  tb_encoder_instance #(
      .N(256)
  ) u_encoder_256 (
      .clk   (clk),
      .errors(encoder_errors[3])
  );

  // SEQUENCE
  task automatic reset_for(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic run(input int cycles, input int source, input int sink);
    source_percent = source;
    sink_percent   = sink;
    repeat (cycles) @(posedge clk);
  endtask

  // Full rate in both directions must move one item every cycle once the
  // pipeline is primed.
  task automatic check_full_rate();
    int skid_start;
    int fifo_start [3];
    run(8, 100, 100);
    skid_start = skid_delivered;
    foreach (fifo_start[fifo]) begin
      fifo_start[fifo] = fifo_delivered[fifo];
    end
    run(FLOW_CYCLES, 100, 100);
    if (skid_delivered - skid_start != FLOW_CYCLES) begin
      errors++;
      $display("skid buffer moved %0d items in %0d cycles", skid_delivered - skid_start,
               FLOW_CYCLES);
    end
    foreach (fifo_start[fifo]) begin
      if (fifo_delivered[fifo] - fifo_start[fifo] != FLOW_CYCLES) begin
        errors++;
        $display("FIFO %0d moved %0d items in %0d cycles", fifo,
                 fifo_delivered[fifo] - fifo_start[fifo], FLOW_CYCLES);
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    source_percent = 0;
    sink_percent = 0;
    foreach (fifo_full_seen[fifo]) begin
      fifo_full_seen[fifo] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic from the first cycle after reset
    run(1, 100, 100);
    check_full_rate();

    // Fill while stalled, then drain
    run(DEEP_FIFO_DEPTH + 4, 100, 0);
    run(DEEP_FIFO_DEPTH + 4, 0, 100);

    run(2000, 50, 50);
    run(2000, 100, 20);
    run(2000, 20, 100);

    // Reset under traffic, with traffic again in the first cycle after it
    run(37, 90, 60);
    reset_for(3);
    check_full_rate();
    run(25, 100, 0);
    reset_for(1);
    run(500, 70, 70);

    // Random rates with random resets
    for (int block = 0; block < RANDOM_CYCLES / 100; block++) begin
      if ($urandom_range(9) == 0) begin
        reset_for(int'($urandom_range(4, 1)));
      end
      run(100, int'($urandom_range(100)), int'($urandom_range(100)));
    end
    run(100, 0, 100);

    errors += skid_errors + arbiter_errors.sum() + picker_errors.sum() + encoder_errors.sum()
        + fifo_errors.sum();
    if (!(&arbiter_covered) || !(&picker_covered)) begin
      errors++;
      $display("arbiter grants covered %b, picker top index covered %b", arbiter_covered,
               picker_covered);
    end
    foreach (fifo_full_seen[fifo]) begin
      if (fifo_full_seen[fifo] == 0) begin
        errors++;
        $display("FIFO %0d never filled", fifo);
      end
    end
    $display("skid buffer delivered %0d, FIFOs delivered %0d %0d %0d in %0d cycles",
             skid_delivered, fifo_delivered[0], fifo_delivered[1], fifo_delivered[2], cycle);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
