// Framer model for decoded frames: dec_out_tready with random stalls
class tb_dec_monitor;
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
    if (bus.dec_out_tvalid === 1'b1 && !valid_seen) begin
      board.dec_valid(bus.dec_out_tlast);
      valid_seen = 1'b1;
    end
    if (bus.dec_out_tvalid === 1'b1 && ready) begin
      board.dec_beat(bus.dec_out_tdata, bus.dec_out_tlast, bus.dec_out_tuser);
      valid_seen = 1'b0;
    end
    if (shared.hold) valid_seen = 1'b0;

    ready = !stall.idle();
    bus.dec_out_tready <= ready;
  endtask
endclass
