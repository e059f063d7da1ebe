// Framer model for soft values: soft_out_tready with its own stalls, or a sink that follows dec_out
class tb_soft_monitor;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_scoreboard board;
  protected tb_random random;
  protected bit ready;
  tb_stall stall;

  // Following sink: soft beat i is taken no earlier than delay cycles after hard beat i
  protected bit follow;
  protected int unsigned delay;
  protected longint unsigned hard_cycles[$];

  function new(virtual tb_fec_if bus, tb_shared shared, tb_scoreboard board, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.board = board;
    this.random = random;
    stall = new(random.split());
  endfunction

  // Starts between frames, when both streams have delivered the same beats
  function void follow_dec_out(int unsigned delay);
    this.delay = delay;
    follow = 1'b1;
    hard_cycles.delete();
  endfunction

  function void stop_following();
    follow = 1'b0;
    hard_cycles.delete();
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    // Without the soft output the ready is random, and tb_top checks that the stream stays zero
    if (!shared.has_soft) begin
      bus.soft_out_tready <= !stall.paused && 1'(random.next());
      return;
    end

    // The dec_out transfer at this edge uses the tready that its monitor drove before it
    if (follow && bus.dec_out_tvalid === 1'b1 && bus.dec_out_tready === 1'b1)
      hard_cycles.push_back(bus.cycle);
    if (bus.soft_out_tvalid === 1'b1 && ready) begin
      board.soft_beat(bus.soft_out_tdata, bus.soft_out_tlast);
      if (follow && hard_cycles.size() > 0) void'(hard_cycles.pop_front());
    end
    if (shared.hold) hard_cycles.delete();

    if (follow) ready = hard_cycles.size() > 0 && hard_cycles[0] + longint'(delay) <= bus.cycle + 1;
    else ready = !stall.idle();
    bus.soft_out_tready <= ready;
  endtask
endclass
