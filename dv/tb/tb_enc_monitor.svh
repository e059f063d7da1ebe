// Framer model for coded slots: enc_out_tready with random stalls
class tb_enc_monitor;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_scoreboard board;
  protected bit ready;
  protected bit valid_seen;
  tb_stall stall;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_scoreboard board, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.board = board;
    stall = new(random);
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    if (bus.enc_out_tvalid === 1'b1 && !valid_seen) begin
      board.enc_valid();
      valid_seen = 1'b1;
    end
    if (bus.enc_out_tvalid === 1'b1 && ready) begin
      board.enc_slot(bus.enc_out_tdata, bus.enc_out_tlast, bus.enc_out_tuser);
      valid_seen = 1'b0;
    end
    if (shared.hold) valid_seen = 1'b0;

    ready = !stall.idle();
    bus.enc_out_tready <= ready;
  endtask
endclass
