// Checker binds for the primitives

bind hv_ram_1r1w hv_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .SAME_ADDRESS_OK(SAME_ADDRESS_OK)
) ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);

bind hv_ram_1r1w_secded hv_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);

bind hv_ram_1r1w_secded hv_ram_1r1w_secded_checker #(
    .DEPTH (DEPTH),
    .CODE_W(CODE_W)
) secded_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .write_enable      (write_enable),
    .write_address     (write_address),
    .write_flip        (write_flip),
    .read_enable       (read_enable),
    .read_address      (read_address),
    .read_corrected    (read_corrected),
    .read_uncorrectable(read_uncorrectable)
);

bind hv_fifo hv_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .pop     (pop),
    .pop_data(pop_data),
    .full    (full),
    .empty   (empty),
    .count   (count)
);

bind hv_skid_buf hv_skid_buf_checker #(
    .WIDTH(WIDTH)
) skid_buf_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
