// Checker binds for the bonded block's top level, forks and coded-output FIFOs

bind hv_fec_bond hv_bond_top_checker #(
    .ENCODER_EN(ENCODER_EN),
    .SOFT_EN   (SOFT_EN)
) top_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .paddr               (paddr),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq),
    .dec_desc_tvalid     (dec_desc_tvalid),
    .dec_desc_tready     (dec_desc_tready),
    .dec_desc_tdata      (dec_desc_tdata),
    .llr0_tvalid         (llr0_tvalid),
    .llr0_tready         (llr0_tready),
    .llr0_tdata          (llr0_tdata),
    .llr0_tlast          (llr0_tlast),
    .llr1_tvalid         (llr1_tvalid),
    .llr1_tready         (llr1_tready),
    .llr1_tdata          (llr1_tdata),
    .llr1_tlast          (llr1_tlast),
    .enc_desc_tvalid     (enc_desc_tvalid),
    .enc_desc_tready     (enc_desc_tready),
    .enc_desc_tdata      (enc_desc_tdata),
    .enc_in_tvalid       (enc_in_tvalid),
    .enc_in_tready       (enc_in_tready),
    .enc_in_tdata        (enc_in_tdata),
    .enc_in_tlast        (enc_in_tlast),
    .dec_out_tvalid      (dec_out_tvalid),
    .dec_out_tready      (dec_out_tready),
    .dec_out_tdata       (dec_out_tdata),
    .dec_out_tlast       (dec_out_tlast),
    .dec_out_tuser       (dec_out_tuser),
    .soft_out_tvalid     (soft_out_tvalid),
    .soft_out_tready     (soft_out_tready),
    .soft_out_tdata      (soft_out_tdata),
    .soft_out_tlast      (soft_out_tlast),
    .enc_out0_tvalid     (enc_out0_tvalid),
    .enc_out0_tready     (enc_out0_tready),
    .enc_out0_tdata      (enc_out0_tdata),
    .enc_out0_tlast      (enc_out0_tlast),
    .enc_out0_tuser      (enc_out0_tuser),
    .enc_out1_tvalid     (enc_out1_tvalid),
    .enc_out1_tready     (enc_out1_tready),
    .enc_out1_tdata      (enc_out1_tdata),
    .enc_out1_tlast      (enc_out1_tlast),
    .enc_out1_tuser      (enc_out1_tuser),
    .fault               (fault),
    .lane_dec_desc_tready(lane_dec_desc_tready),
    .length_room         ({lane1_length.room, lane0_length.room})
);

// The forks have no clock, so their checkers sit in the top level
bind hv_fec_bond hv_bond_fork_checker dec_desc_fork_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_tvalid  (dec_desc_tvalid),
    .in_tready  (dec_desc_tready),
    .room       (lane0_length.room && lane1_length.room),
    .lane_tready(lane_dec_desc_tready),
    .lane_tvalid(lane_dec_desc_tvalid),
    .transfer   (dec_desc_transfer),
    .fault      (fault)
);

bind hv_fec_bond hv_bond_fork_checker enc_desc_fork_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_tvalid  (enc_desc_tvalid),
    .in_tready  (enc_desc_tready),
    .room       (1'b1),
    .lane_tready(lane_enc_desc_tready),
    .lane_tvalid(lane_enc_desc_tvalid),
    .transfer   (unused_enc_desc_transfer),
    .fault      (fault)
);

bind hv_fec_bond hv_bond_fork_checker enc_in_fork_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_tvalid  (enc_in_tvalid),
    .in_tready  (enc_in_tready),
    .room       (1'b1),
    .lane_tready(lane_enc_in_tready),
    .lane_tvalid(lane_enc_in_tvalid),
    .transfer   (unused_enc_in_transfer),
    .fault      (fault)
);

bind hv_bond_enc_out hv_bond_enc_out_checker enc_out_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .coded_tvalid(coded.tvalid),
    .coded_tready(coded.tready),
    .take        (take),
    .room        (room),
    .push        (push),
    .full        (full),
    .empty       (empty),
    .port_tvalid (port.tvalid),
    .port_tready (port.tready),
    .port_tdata  (port.tdata),
    .port_tlast  (port.tlast),
    .port_tuser  (port.tuser)
);
