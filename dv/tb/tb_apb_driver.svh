// APB4 requester: one transfer at a time, checking the wait states of every transfer
class tb_apb_request;
  bit write;
  logic [APB_ADDR_W-1:0] address;
  logic [APB_DATA_W-1:0] data;
  logic [3:0] strobe;
  logic [APB_DATA_W-1:0] read_data;
  bit error;
  bit done;
  int unsigned wait_states;
  longint unsigned start_cycle;
endclass

class tb_apb_driver;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_random random;
  protected tb_apb_request pending[$];
  protected tb_apb_request current;
  protected bit access;
  int unsigned most_wait_states;
  int unsigned transfers;

  // A transfer stuck this long is abandoned, so that the test can report it
  localparam int unsigned STUCK_CYCLES = 64;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_random random);
    this.bus = bus;
    this.shared = shared;
    this.random = random;
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  function void request(tb_apb_request item);
    pending.push_back(item);
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected task step();
    // Access phase
    if (current != null && access) begin
      if (bus.pready === 1'b1) begin
        current.read_data = bus.prdata;
        current.error = bus.pslverr;
        current.done = 1'b1;
        if (current.wait_states > most_wait_states) most_wait_states = current.wait_states;
        if (current.wait_states > MAX_WAIT_STATES)
          shared.error($sformatf(
                       "APB %s of 0x%03h took %0d wait states",
                       current.write ? "write" : "read",
                       current.address,
                       current.wait_states
                       ));
        transfers++;
        shared.last_activity = bus.cycle;
        current = null;
        access = 1'b0;
      end else begin
        current.wait_states++;
        if (current.wait_states > STUCK_CYCLES) begin
          shared.error($sformatf("APB transfer to 0x%03h never completed", current.address));
          current.error = 1'b1;
          current.done = 1'b1;
          current = null;
          access = 1'b0;
        end
      end
    end else if (current != null) begin
      access = 1'b1;
      bus.penable <= 1'b1;
    end

    // Setup phase of the next transfer
    if (current == null) begin
      if (pending.size() > 0 && !shared.hold) begin
        current = pending.pop_front();
        current.start_cycle = bus.cycle;
        bus.psel <= 1'b1;
        bus.penable <= 1'b0;
        bus.pwrite <= current.write;
        bus.paddr <= current.address;
        bus.pwdata <= current.write ? current.data : APB_DATA_W'(random.next());
        bus.pstrb <= current.write ? current.strobe : 4'b0000;
        bus.pprot <= 3'(random.next());
      end else begin
        bus.psel <= 1'b0;
        bus.penable <= 1'b0;
      end
    end
  endtask

  task transfer(tb_apb_request item);
    request(item);
    while (!item.done) @(negedge bus.clk);
  endtask

  task write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data, logic [3:0] strobe,
             output bit error);
    tb_apb_request item = new();
    item.write = 1'b1;
    item.address = address;
    item.data = data;
    item.strobe = strobe;
    transfer(item);
    error = item.error;
  endtask

  task read(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data, output bit error);
    tb_apb_request item = new();
    item.write   = 1'b0;
    item.address = address;
    transfer(item);
    data  = item.read_data;
    error = item.error;
  endtask
endclass
