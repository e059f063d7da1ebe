// Binding of the formal twins of the primitives

bind hv_fifo hv_fifo_formal_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_formal_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);

bind hv_skid_buf hv_skid_buf_formal_checker #(
    .WIDTH(WIDTH)
) skid_buf_formal_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
