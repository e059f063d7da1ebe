// Checker bindings for the bonded block's APB bridge, shell registers and lockstep check
bind hv_bond_apb hv_bond_apb_checker u_hv_bond_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .link_paddr({shell.paddr, lane1.paddr, lane0.paddr}),
    .link_psel({shell.psel, lane1.psel, lane0.psel}),
    .link_penable({shell.penable, lane1.penable, lane0.penable}),
    .link_pwrite({shell.pwrite, lane1.pwrite, lane0.pwrite}),
    .link_pwdata({shell.pwdata, lane1.pwdata, lane0.pwdata}),
    .link_pstrb({shell.pstrb, lane1.pstrb, lane0.pstrb}),
    .link_pready({shell.pready, lane1.pready, lane0.pready}),
    .link_prdata({shell.prdata, lane1.prdata, lane0.prdata}),
    .link_pslverr({shell.pslverr, lane1.pslverr, lane0.pslverr}),
    .clear_counters(events.clear_counters)
);

bind hv_bond_regs hv_bond_regs_checker #(
    .STATS_EN(STATS_EN)
) u_hv_bond_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(apb.paddr),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .irq(irq),
    .irq_set(irq_set),
    .irq_status(interrupts.status),
    .irq_enable(interrupts.enable),
    .clear_counters(events.clear_counters),
    .count_event(count_event),
    .count(count)
);

bind hv_bond_lockstep hv_bond_lockstep_checker u_hv_bond_lockstep_checker (
    .clk(clk),
    .rst_n(rst_n),
    .control(control),
    .fault(events.fault),
    .fault_set(events.fault_set),
    .fault_groups(events.fault_groups)
);
