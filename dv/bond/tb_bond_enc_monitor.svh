// Framer model for one lane's coded slots, which takes slots unchecked after a lockstep fault
class tb_bond_enc_monitor extends tb_enc_monitor;
  bit lenient;
  int lenient_slots;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_scoreboard board, tb_random random);
    super.new(bus, shared, board, random);
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      if (lenient) take_unchecked();
      else step();
    end
  endtask

  protected task take_unchecked();
    if (bus.enc_out_tvalid === 1'b1 && ready) begin
      lenient_slots++;
      shared.last_activity = bus.cycle;
    end
    valid_seen = 1'b0;
    ready = !stall.idle();
    bus.enc_out_tready <= ready;
  endtask
endclass
