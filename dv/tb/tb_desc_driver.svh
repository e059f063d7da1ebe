// Descriptor source for the decoder or the encoder descriptor stream
class tb_desc_driver;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected bit decoder;
  protected tb_job queue[$];
  protected tb_job current;
  protected tb_random random;
  protected longint unsigned presented;
  tb_stall stall;

  function new(virtual tb_fec_if bus, tb_shared shared, bit decoder, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.decoder = decoder;
    this.random = random;
    stall = new(random.split());
  endfunction

  function void push(tb_job job);
    queue.push_back(job);
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  // A descriptor has waited at the port this many cycles
  function bit blocked(int unsigned cycles);
    return current != null && bus.cycle - presented >= longint'(cycles);
  endfunction

  function int waiting();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  // A job whose profile differs between the banks has not yet been accepted
  function bit unstable_waiting();
    if (current != null && !shared.stable_profiles[current.profile]) return 1'b1;
    foreach (queue[n]) if (!shared.stable_profiles[queue[n].profile]) return 1'b1;
    return 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    logic ready;
    ready = decoder ? bus.dec_desc_tready : bus.enc_desc_tready;

    // Transfer at this edge
    if (current != null && ready === 1'b1) begin
      current.desc_cycle   = bus.cycle;
      shared.last_activity = bus.cycle;
      if (shared.restrict_profiles && !shared.stable_profiles[current.profile])
        shared.error($sformatf(
                     "testbench: %s descriptor with an unstable profile accepted during a commit",
                     decoder ? "decoder" : "encoder"
                     ));
      else if (!shared.restrict_profiles && !current.any_bank && current.bank != shared.active_bank)
        shared.error($sformatf(
                     "testbench: descriptor for bank %0d accepted with bank %0d active",
                     current.bank,
                     shared.active_bank
                     ));
      current = null;
    end

    if (shared.hold) begin
      queue.delete();
      current = null;
    end

    // Next descriptor
    if (current == null && queue.size() > 0 && !stall.idle()) begin
      current   = queue.pop_front();
      presented = bus.cycle;
    end

    if (decoder) begin
      bus.dec_desc_tvalid <= current != null;
      bus.dec_desc_tdata  <= current != null ? current.descriptor : DESC_W'(random.next());
    end else begin
      bus.enc_desc_tvalid <= current != null;
      bus.enc_desc_tdata  <= current != null ? current.descriptor : DESC_W'(random.next());
    end
  endtask
endclass
