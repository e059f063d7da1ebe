// Demapper model: LLR slots of each decoder job on llr_*
class tb_llr_driver;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_dec_job queue[$];
  protected tb_dec_job current;
  protected int slot;
  protected bit presenting;
  protected tb_random random;
  tb_stall stall;
  longint unsigned accepted;
  longint unsigned first_accept;
  longint unsigned last_accept;

  // One slot of one frame can be held back, which stops the decoder inside that frame
  protected tb_dec_job hold_job;
  protected int hold_slot;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.random = random;
    stall = new(random.split());
  endfunction

  function void push(tb_dec_job job);
    queue.push_back(job);
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function int waiting();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  // The frame being sent, or the next one
  function tb_dec_job sending();
    if (current != null) return current;
    return queue.size() > 0 ? queue[0] : null;
  endfunction

  // Slots of a frame already offered or sent
  function int slots_started(tb_dec_job job);
    if (job != current) return 0;
    return presenting ? slot + 1 : slot;
  endfunction

  function void hold(tb_dec_job job, int index);
    hold_job  = job;
    hold_slot = index;
  endfunction

  function void release_hold();
    hold_job = null;
  endfunction

  // The held slot is next and not offered
  function bit holding();
    return hold_job != null && current == hold_job && slot == hold_slot && !presenting;
  endfunction

  function void clear_measurement();
    accepted = 0;
    first_accept = 0;
    last_accept = 0;
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    bit [LLR_SLOT_W-1:0] data;
    bit last;

    // Transfer at this edge
    if (presenting && bus.llr_tready === 1'b1) begin
      record(current, slot);
      slot++;
      presenting = 1'b0;
      if (slot == current.slots) begin
        current.sent = 1'b1;
        current.release_model();
        current = null;
      end
    end

    if (shared.hold) begin
      queue.delete();
      current = null;
      presenting = 1'b0;
      hold_job = null;
    end

    // Next slot
    if (!presenting) begin
      if (current == null && queue.size() > 0) begin
        current = queue.pop_front();
        slot = 0;
      end
      if (current != null && !(current == hold_job && slot == hold_slot) && !stall.idle()) begin
        tb_dec_slot(current.id, slot, data, last);
        bus.llr_tdata <= data;
        bus.llr_tlast <= last;
        presenting = 1'b1;
      end else begin
        bus.llr_tdata <= LLR_SLOT_W'(random.next());
        bus.llr_tlast <= 1'(random.next());
      end
    end
    bus.llr_tvalid <= presenting;
  endtask

  protected function void record(tb_dec_job job, int index);
    longint unsigned low_through;
    low_through = bus.advance_low + (bus.advance === 1'b1 ? 0 : 1);
    shared.last_activity = bus.cycle;
    if (accepted == 0) first_accept = bus.cycle;
    accepted++;
    last_accept = bus.cycle;

    if (index == 0) begin
      job.entered = 1'b1;
      job.first_cycle = bus.cycle;
      job.low_through_first = low_through;
      job.continuous = 1'b1;
    end else if (index <= job.last_slot && bus.cycle != job.previous_cycle + 1) begin
      job.continuous = 1'b0;
    end
    if (index == 1) job.second_cycle = bus.cycle;
    if (index == job.last_slot) begin
      job.last_cycle = bus.cycle;
      job.low_through_last = low_through;
      job.gap_before_last = index > 0 && bus.cycle != job.previous_cycle + 1;
    end
    job.previous_cycle = bus.cycle;
  endfunction
endclass
