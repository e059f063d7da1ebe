// Information source: the beats of each encoder job on enc_in_*
class tb_info_driver;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_enc_job queue[$];
  protected tb_enc_job current;
  protected int beat;
  protected bit presenting;
  protected tb_random random;
  tb_stall stall;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.random = random;
    stall = new(random.split());
  endfunction

  function void push(tb_enc_job job);
    queue.push_back(job);
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function int waiting();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    bit [BEAT_W-1:0] data;
    bit last;

    // Transfer at this edge
    if (presenting && bus.enc_in_tready === 1'b1) begin
      current.beat_cycle[beat] = bus.cycle;
      shared.last_activity = bus.cycle;
      beat++;
      presenting = 1'b0;
      if (beat == current.beats) begin
        current.sent = 1'b1;
        current.release_model();
        current = null;
      end
    end

    if (shared.hold) begin
      queue.delete();
      current = null;
      presenting = 1'b0;
    end

    // Next beat
    if (!presenting) begin
      if (current == null && queue.size() > 0) begin
        current = queue.pop_front();
        beat = 0;
      end
      if (current != null && !stall.idle()) begin
        tb_enc_beat(current.id, beat, data, last);
        bus.enc_in_tdata <= data;
        bus.enc_in_tlast <= last;
        presenting = 1'b1;
      end else begin
        bus.enc_in_tdata <= BEAT_W'(random.next());
        bus.enc_in_tlast <= 1'(random.next());
      end
    end
    bus.enc_in_tvalid <= presenting;
  endtask
endclass
