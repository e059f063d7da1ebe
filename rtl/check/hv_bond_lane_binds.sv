// Checker binds for the LLR lanes, the framer, the join and the status merge

bind hv_bond_framer hv_bond_framer_checker #(
    .SLOT_W(SLOT_W)
) framer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_valid     (slot_valid),
    .slot_data      (slot_data),
    .slot_last      (slot_last),
    .slot_pop       (slot_pop),
    .length_valid   (length_valid),
    .length         (length),
    .length_in_range(length_in_range),
    .length_pop     (length_pop),
    .emit           (emit),
    .framed_tvalid  (framed.tvalid),
    .framed_tready  (framed.tready),
    .framed_tdata   (framed.tdata),
    .framed_tlast   (framed.tlast),
    .flags_push     (flags.push),
    .flags_flags    (flags.flags),
    .flags_room     (flags.room)
);

bind hv_bond_llr_lane hv_bond_llr_lane_checker llr_lane_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .llr_tvalid (llr.tvalid),
    .llr_tready (llr.tready),
    .llr_tdata  (llr.tdata),
    .llr_tlast  (llr.tlast),
    .deskew_full(deskew_full),
    .length_push(length.push),
    .length_room(length.room)
);

bind hv_bond_join hv_bond_join_checker join_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .lane0_tvalid(lane0.tvalid),
    .lane0_tready(lane0.tready),
    .lane0_tlast (lane0.tlast),
    .lane1_tvalid(lane1.tvalid),
    .lane1_tready(lane1.tready),
    .lane1_tlast (lane1.tlast),
    .fault       (fault),
    .llr_tvalid  (llr_tvalid),
    .llr0_tdata  (llr0_tdata),
    .llr1_tdata  (llr1_tdata),
    .llr_tlast   (llr_tlast),
    .llr_tready  (llr_tready)
);

bind hv_bond_status hv_bond_status_checker status_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .room          (room),
    .empty         ({g_lane[1].empty, g_lane[0].empty}),
    .owed          ({g_lane[1].owed_q, g_lane[0].owed_q}),
    .dec_out_tvalid(dec_out_tvalid),
    .dec_out_tready(dec_out_tready),
    .dec_out_tlast (dec_out_tlast),
    .lane_tuser    (lane_tuser),
    .dec_out_tuser (dec_out_tuser),
    .written       (events.written)
);
