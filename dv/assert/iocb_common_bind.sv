bind iocb_skid_buffer iocb_skid_buffer_checker #(
    .WIDTH(WIDTH)
) u_skid_buffer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind iocb_fifo iocb_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind iocb_ram_1r1w iocb_ram_1r1w_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_ram_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
