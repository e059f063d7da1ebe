// Binding of the formal twin of the LLR input buffer

bind hv_llr_ingress hv_llr_ingress_formal_checker #(
    .BUFFER_DEPTH(BUFFER_DEPTH)
) llr_ingress_formal_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .accept     (accept),
    .llr_tdata  (llr_tdata),
    .llr_tlast  (llr_tlast),
    .advance    (advance_q),
    .take       (control.take),
    .pop_next   (control.pop_next),
    .pop        (pop),
    .count      (count),
    .held_one   (held_one_q),
    .held_two   (held_two_q),
    .head_last  (last_q[0]),
    .second_last(last_q[1]),
    .head       (head)
);
